`verilator_config

// The shared include files declare every constant of the block, and each module uses a subset.
// A file pattern here applies to the including module, so the waiver matches the HFH_ prefix.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HFH_*"

// CHAN_STATE defines bits 5:0, and bits 7:6 of the arbiter state are not mapped.
lint_off -rule UNUSEDSIGNAL -file "*hfh_csr.v" -match "*'arb_stat_state'*"

// The last synchronizer stage is the released reset, so it is both a flop and an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*hfh_rst_sync.v" -match "*sync_q*"
