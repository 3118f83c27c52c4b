// Random commit-pipe stimulus for the SSBF and verify proof harness, run under Verilator

module obl_verify_ssbf_formal_sim;
  import obl_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned LOADS = COMMIT_LOAD_LANES;
  localparam int unsigned STORES = COMMIT_STORE_LANES;

  logic                             clk_i;
  logic                             rst_ni;
  obl_csr_ctrl_t                    ctrl;
  obl_cmt_load_t       [ LOADS-1:0] load_c4;
  obl_cmt_store_t      [STORES-1:0] store_c4;
  obl_flush_t                       flush;
  obl_evt_t            [ LOADS-1:0] stamp;
  obl_sal_entry_t      [ LOADS-1:0] sal;
  obl_sal_entry_t      [ LOADS-1:0] train_sal;
  obl_sb_search_resp_t              sb_resp;
  obl_l1_commit_resp_t              l1_resp;
  logic                             hold;

  obl_verify_ssbf_formal u_harness (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .csr_all_ctrl         (ctrl),
      .cmt_ver_load_c4      (load_c4),
      .cmt_ver_store_c4     (store_c4),
      .cmt_all_flush_c8     (flush),
      .svw_ver_stamp_c4     (stamp),
      .svw_ver_sal_c4       (sal),
      .svw_ver_train_sal_c5 (train_sal),
      .sb_ver_search_c6     (sb_resp),
      .l1_lsu_commit_resp_c6(l1_resp),
      .ver_cmt_hold         (hold)
  );

  // Loads that left C7 without re-execution, so the check had work to do
  int unsigned clean_loads;

  always @(posedge clk_i) begin
    for (int l = 0; l < LOADS; l++) begin
      if (u_harness.leaves_unverified[l]) clean_loads++;
    end
  end

  initial begin
    clk_i = 1'b0;
    #2;
    forever #1 clk_i = ~clk_i;
  end

  initial begin
    obl_rob_id_t next_rob;
    obl_ssn_t    next_ssn;
    obl_evt_t    event_count;
    ctrl        = '0;
    load_c4     = '0;
    store_c4    = '0;
    flush       = '0;
    stamp       = '0;
    sal         = '0;
    train_sal   = '0;
    sb_resp     = '0;
    l1_resp     = '0;
    next_rob    = '0;
    next_ssn    = obl_ssn_t'(1);
    clean_loads = 0;
    event_count = '0;

    rst_ni      = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // A held C4 keeps its group and its table reads
      if (!u_harness.u_env.held_q) begin
        load_c4  = '0;
        store_c4 = '0;
        for (int slot = 0; slot < LOADS + STORES; slot++) begin
          if ($urandom_range(2) != 0) begin
            if (slot % 2 == 0) begin
              store_c4[slot/2].valid   = 1'b1;
              store_c4[slot/2].rob_id  = next_rob;
              store_c4[slot/2].granule = obl_granule_t'($urandom_range(5));
              store_c4[slot/2].mask    = obl_byte_mask_t'($urandom_range(255, 1));
              store_c4[slot/2].data    = {$urandom, $urandom};
              store_c4[slot/2].ssn     = next_ssn;
              next_ssn++;
            end else begin
              load_c4[slot/2].valid   = 1'b1;
              load_c4[slot/2].rob_id  = next_rob;
              load_c4[slot/2].fault   = $urandom_range(7) == 0;
              load_c4[slot/2].granule = obl_granule_t'($urandom_range(5));
              load_c4[slot/2].mask    = 8'hff;
              load_c4[slot/2].size    = OBL_SIZE_D;
              load_c4[slot/2].value   = {$urandom, $urandom};
              load_c4[slot/2].ref_ssn = next_ssn - obl_ssn_t'($urandom_range(3, 1));
              load_c4[slot/2].ref_evt = event_count - obl_evt_t'($urandom_range(2));
              load_c4[slot/2].outcome = obl_outcome_e'($urandom_range(7) == 0 ? 2 : 0);
            end
            next_rob++;
          end
        end
        for (int l = 0; l < LOADS; l++) begin
          stamp[l] = event_count - obl_evt_t'($urandom_range(2));
          sal[l]   = '0;
        end
      end

      if ($urandom_range(7) == 0) begin
        event_count++;
      end
      rst_ni          = !($urandom_range(999) == 0);
      flush           = '0;
      flush.valid     = $urandom_range(39) == 0;
      ctrl.reexec_all = $urandom_range(15) == 0;
      l1_resp.valid   = 1'b1;
      l1_resp.hit     = $urandom_range(7) != 0;
      l1_resp.data    = {$urandom, $urandom};
      sb_resp.mask    = 8'($urandom);
      sb_resp.data    = {$urandom, $urandom};
    end

    $display("PASS SSBF and verify harness, %0d cycles, %0d loads left unverified", CYCLES,
             clean_loads);
    $finish;
  end

endmodule
