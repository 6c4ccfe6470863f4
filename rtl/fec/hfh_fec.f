rtl/fec/hfh_syn_align.v
rtl/fec/hfh_syn_engine.v
rtl/fec/hfh_syn_known.v
rtl/fec/hfh_syn_power.v
rtl/fec/hfh_syn_candidate.v
rtl/fec/hfh_syn_place.v
rtl/fec/hfh_syn_queues.v
rtl/fec/hfh_syn_cursor.v
rtl/fec/hfh_syn_ring.v
rtl/fec/hfh_syn_table.v
rtl/fec/hfh_syn_slots.v
rtl/fec/hfh_syn_sus.v
rtl/fec/hfh_syn.v
rtl/fec/hfh_era_find_first.v
rtl/fec/hfh_era_weights.v
rtl/fec/hfh_era.v
rtl/fec/hfh_kes_factors.v
rtl/fec/hfh_kes_erasure_mul.v
rtl/fec/hfh_kes_solver.v
rtl/fec/hfh_kes_chien.v
rtl/fec/hfh_kes_lane.v
rtl/fec/hfh_kes.v
rtl/fec/hfh_fix_count.v
rtl/fec/hfh_fix_dot.v
rtl/fec/hfh_fix_ahead.v
rtl/fec/hfh_fix_load.v
rtl/fec/hfh_fix_flight.v
rtl/fec/hfh_fix_sched.v
rtl/fec/hfh_fix_fill.v
rtl/fec/hfh_fix_rel.v
rtl/fec/hfh_fix.v
rtl/fec/hfh_fec.v
