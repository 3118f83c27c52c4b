`verilator_config
// Lint waivers, each with its reason on the same line

lint_off -rule SYNCASYNCNET -file "*/obl_reset_sync.sv" // the synchronizer shifts its own flops on clk_i and its output is the asynchronous reset of the block
lint_off -rule UNUSEDSIGNAL -file "*/obl_share_counters.sv" -match "*'committed_q'*" // the group outputs committed_q only for the bound checker, which compares it with renamed at each bypass retire
