// Reset check of the synthesized obl_bypass_pred netlist with its RAM macros

module obl_bypass_pred_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SWEEP_CYCLES = 512;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // No group is offered until the idle cycles after the sweep are checked,
  // and nothing trains or flushes. The control bits are at their reset
  // values, so the predictor is enabled.
  logic rename_valid = 1'b0;
  obl_rename_group_t rename_group = '0;
  obl_train_req_t [COMMIT_LOAD_LANES-1:0] train = '0;
  obl_flush_t flush = '0;
  obl_csr_ctrl_t ctrl;

  assign ctrl.reexec_all = 1'b0;
  assign ctrl.predictor_enable = 1'b1;
  assign ctrl.counters_enable = 1'b1;

  // Outputs
  obl_pred_result_t [RENAME_WIDTH-1:0] result;
  logic stall;
  logic busy;

  obl_bypass_pred dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .core_lsu_rename_valid_rn0(rename_valid),
      .core_lsu_rename_group_rn0(rename_group),
      .ren_ssn_fire_rn0         (rename_valid),
      .cmt_pred_train_c8        (train),
      .cmt_all_flush_c8         (flush),
      .csr_all_ctrl             (ctrl),
      .pred_ren_result_rn1      (result),
      .pred_ren_stall           (stall),
      .pred_ren_busy            (busy)
  );

  // Control outputs
  // The reset sweep clears the valid bits in the 512 cycles that start with
  // the release, and busy is high in reset and through the sweep. Nothing
  // flushes, so the predictor never stalls rename. The hit bits must be known
  // in every cycle, and once the sweep is done every way is invalid, so no
  // slot can hit.
  task automatic check_outputs(logic busy_expected, logic swept);
    logic [31:0] hits;
    check_value("pred_ren_busy", 32'(busy), 32'(busy_expected));
    check_value("pred_ren_stall", 32'(stall), '0);
    hits = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) hits[i] = result[i].hit;
    if ($isunknown(hits)) fail($sformatf("pred_ren_result_rn1.hit is %b", hits[RENAME_WIDTH-1:0]));
    else if (swept && hits != '0) begin
      fail($sformatf("pred_ren_result_rn1.hit is %b after the sweep", hits[RENAME_WIDTH-1:0]));
    end
  endtask

  // Lookups after the sweep
  // Groups of three loads at random PCs and histories read sets all over
  // both tables, and each must miss in RN1, because the sweep has cleared
  // every way that reset left unknown.
  localparam int unsigned LOOKUP_GROUPS = 64;

  task automatic check_lookups();
    obl_rename_op_t load;
    for (int group = 0; group < LOOKUP_GROUPS; group++) begin
      rename_valid = 1'b1;
      rename_group = '0;
      for (int i = 0; i < RENAME_LOADS; i++) begin
        load = '0;
        load.valid = 1'b1;
        load.attr.kind = OBL_KIND_LOAD;
        load.attr.size = OBL_SIZE_D;
        load.pc = {$urandom, $urandom} & ~64'h3;
        load.history = HISTORY_W'($urandom);
        load.dest_valid = 1'b1;
        rename_group[i] = load;
      end
      @(negedge clk);
      rename_valid = 1'b0;
      rename_group = '0;
      check_outputs(1'b0, 1'b1);
    end
  endtask

  // Reset, the sweep, idle cycles, then lookups
  initial begin
    failure_count = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_outputs(1'b1, 1'b0);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < SWEEP_CYCLES + CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs(cycle < SWEEP_CYCLES, cycle >= SWEEP_CYCLES);
    end
    check_lookups();
    @(negedge clk);
    check_outputs(1'b0, 1'b1);

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset, the sweep, %0d cycles after it and %0d lookups",
               failure_count, CHECK_CYCLES, LOOKUP_GROUPS * RENAME_LOADS);
    end else begin
      $display(
          "PASS busy for the %0d sweep cycles, no stall, hits known, none in %0d idle cycles and %0d lookups after the sweep",
          SWEEP_CYCLES, CHECK_CYCLES, LOOKUP_GROUPS * RENAME_LOADS);
    end
    $finish;
  end

endmodule
