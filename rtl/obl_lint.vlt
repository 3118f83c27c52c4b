`verilator_config
// Lint waivers, each with its reason on the same line

lint_off -rule SYNCASYNCNET -file "*/obl_reset_sync.sv" // the synchronizer shifts its own flops on clk_i and its output is the asynchronous reset of the block
lint_off -rule UNUSEDSIGNAL -file "*/obl_share_counters.sv" -match "*'committed_q'*" // the group outputs committed_q only for the bound checker, which compares it with renamed at each bypass retire
lint_off -rule UNUSEDPARAM -file "*/obl_ssn_alloc.sv" -match "*: 'SRQ_ENTRIES'" // the allocator takes the SRQ size only for its bound checker, which bounds the stores in flight by it
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'SSBF_*'" // size parameters take the name of the package default they replace, with the widths derived from them, so module bodies read the reduced size unchanged
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'SAL_*'" // the same for the store address log
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'SRQ_ENTRIES'" // the same for the SRQ, whose index type keeps its full width
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'PREG_COUNT'" // the same for the physical registers, whose tag type keeps its full width
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'CKPT_COUNT'" // the same for the checkpoints, whose id type keeps its full width
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'STAMP_SET*'" // the same for the stamp table
lint_off -rule UNUSEDPARAM -file "rtl/obl_pkg.sv" -match "*: 'SSBF_*_W'" // every user of the SSBF widths derives its own from its size parameter
lint_off -rule UNUSEDPARAM -file "rtl/obl_pkg.sv" -match "*: 'SAL_INDEX_W'" // the same for the log index
lint_off -rule VARHIDDEN -file "rtl/obl_*.sv" -match "*upper scope: 'SB_*'" // the same for the store buffer, which a proof builds at 4 entries
