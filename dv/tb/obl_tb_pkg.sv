// Testbench classes for obl_top

package obl_tb_pkg;
  import obl_pkg::*;

  // Sizes of the design under test
  // A build of the layout configuration reduces them through OBL_TB_<name>
  // defines, and obl_tb_top hands them to obl_top.
`ifdef OBL_TB_SSBF_ENTRIES
  localparam int unsigned SSBF_ENTRIES = `OBL_TB_SSBF_ENTRIES;
`else
  localparam int unsigned SSBF_ENTRIES = obl_pkg::SSBF_ENTRIES;
`endif
`ifdef OBL_TB_SAL_ENTRIES
  localparam int unsigned SAL_ENTRIES = `OBL_TB_SAL_ENTRIES;
`else
  localparam int unsigned SAL_ENTRIES = obl_pkg::SAL_ENTRIES;
`endif
`ifdef OBL_TB_SRQ_ENTRIES
  localparam int unsigned SRQ_ENTRIES = `OBL_TB_SRQ_ENTRIES;
`else
  localparam int unsigned SRQ_ENTRIES = obl_pkg::SRQ_ENTRIES;
`endif
`ifdef OBL_TB_PREG_COUNT
  localparam int unsigned PREG_COUNT = `OBL_TB_PREG_COUNT;
`else
  localparam int unsigned PREG_COUNT = obl_pkg::PREG_COUNT;
`endif
`ifdef OBL_TB_CKPT_COUNT
  localparam int unsigned CKPT_COUNT = `OBL_TB_CKPT_COUNT;
`else
  localparam int unsigned CKPT_COUNT = obl_pkg::CKPT_COUNT;
`endif
`ifdef OBL_TB_STAMP_SETS
  localparam int unsigned STAMP_SETS = `OBL_TB_STAMP_SETS;
`else
  localparam int unsigned STAMP_SETS = obl_pkg::STAMP_SETS;
`endif

  // The performance targets are specified for the full sizes only
  localparam bit FULL_SIZES = SSBF_ENTRIES == obl_pkg::SSBF_ENTRIES && SAL_ENTRIES == obl_pkg::SAL_ENTRIES &&
      SRQ_ENTRIES == obl_pkg::SRQ_ENTRIES && PREG_COUNT == obl_pkg::PREG_COUNT &&
      CKPT_COUNT == obl_pkg::CKPT_COUNT && STAMP_SETS == obl_pkg::STAMP_SETS;

  // libc exit, so that a failing run ends on its own FAIL line with a non-zero status
  import "DPI-C" function void exit(int status);
  // Writes the coverage data file, which the simulator would only write on $finish
  import "DPI-C" function void obl_tb_coverage_write();
  // The register header that software includes, compiled in by obl_tb_regs.cpp
  import "DPI-C" function int obl_tb_regs_header(input string name, output longint unsigned value);
  import "DPI-C" function longint unsigned obl_tb_regs_status_field(input int field, input longint unsigned status);

  // Run bookkeeping shared by the classes and the bound checker
  string       run_test_name = "none";
  int unsigned run_seed = 0;
  longint      run_cycle = 0;
  int unsigned run_error_count = 0;
  string       run_first_error = "";
  int unsigned run_error_limit = 20;

  function automatic void tb_error(string msg);
    if (run_error_count < run_error_limit) $display("[%0d] ERROR %s", run_cycle, msg);
    if (run_error_count == 0) run_first_error = msg;
    run_error_count++;
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", run_cycle, msg);
  endfunction

  // Print the final line and leave the simulator
  function automatic void tb_end();
    obl_tb_coverage_write();
    if (run_error_count == 0) begin
      $display("PASS %s %0d", run_test_name, run_seed);
      $fflush();
      exit(0);
    end else begin
      $display("FAIL %s %0d: %s (%0d errors)", run_test_name, run_seed, run_first_error,
               run_error_count);
      $fflush();
      exit(1);
    end
  endfunction

  // Reset release as seen at the ports, counted from the cycle in which rst_ni rises. The
  // synchronizer keeps every port quiet for two cycles, and rename ready then stays low for the
  // 512 cycles of the predictor sweep, which starts with the synchronized release.
  localparam int RELEASE_QUIET_CYCLES = 2;
  localparam int PRED_SWEEP_CYCLES = 512;
  localparam int RENAME_READY_AFTER_RELEASE = RELEASE_QUIET_CYCLES + PRED_SWEEP_CYCLES;

  // Rename refusals with room in the SRQ that the predictor may cause: only in the 24 cycles after
  // a flush, while the training requests queued before it are written.
  localparam int FLUSH_TRAIN_CYCLES = 24;
  localparam int PRED_STALL_BOUND = 0;

  typedef class obl_tb_env;

  `include "obl_tb_cfg.svh"
  `include "obl_tb_op.svh"
  `include "obl_tb_prf.svh"
  `include "obl_tb_tlb.svh"
  `include "obl_tb_refmem.svh"
  `include "obl_tb_l1.svh"
  `include "obl_tb_stream.svh"
  `include "obl_tb_csr.svh"
  `include "obl_tb_scoreboard.svh"
  `include "obl_tb_core.svh"
  `include "obl_tb_sched.svh"
  `include "obl_tb_env.svh"
  `include "obl_tb_tests.svh"
  `include "obl_tb_tests_order.svh"
  `include "obl_tb_tests_kernel.svh"
  `include "obl_tb_tests_bypass.svh"
  `include "obl_tb_tests_corner.svh"
  `include "obl_tb_tests_rename.svh"
  `include "obl_tb_tests_wrap.svh"
  `include "obl_tb_tests_merge.svh"
  `include "obl_tb_tests_stamp.svh"
  `include "obl_tb_tests_overlap.svh"
  `include "obl_tb_tests_recovery.svh"
  `include "obl_tb_tests_progress.svh"
  `include "obl_tb_tests_deferred.svh"
  `include "obl_tb_tests_rules.svh"
  `include "obl_tb_factory.svh"
endpackage
