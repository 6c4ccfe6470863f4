rtl/gap/hfh_gap_pick.v
rtl/gap/hfh_gap_port.v
rtl/gap/hfh_gap_event.v
rtl/gap/hfh_gap_scan.v
rtl/gap/hfh_gap_delay.v
rtl/gap/hfh_gap_force.v
rtl/gap/hfh_gap.v
