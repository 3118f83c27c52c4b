`verilator_config
// Lint waivers, each with its reason on the same line

lint_off -rule SYNCASYNCNET -file "*/obl_reset_sync.sv" // the synchronizer shifts its own flops on clk_i and its output is the asynchronous reset of the block
