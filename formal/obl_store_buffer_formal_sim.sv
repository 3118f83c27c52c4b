// Random stimulus for the store buffer proof harness, run under Verilator

module obl_store_buffer_formal_sim;
  import obl_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned LANES = COMMIT_STORE_LANES;

  logic                                              clk_i;
  logic                                              rst_ni;
  obl_cmt_store_t     [   LANES-1:0]                 write;
  logic                                              fence;
  obl_sb_search_req_t                                search;
  logic               [   LANES-1:0]                 ready;
  obl_ssn_t                                          commit_ssn;
  obl_granule_t       [         1:0]                 watch_granule;
  logic               [         1:0][      2:0]      watch_byte;
  logic               [   LANES-1:0]                 track_pick;
  logic               [         1:0][LANES-1:0][7:0] write_label;
  logic               [SB_INDEX_W:0]                 free_count;
  obl_cmt_store_t     [   LANES-1:0]                 drive;

  obl_store_buffer_formal u_harness (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmt_sb_write_c7   (write),
      .cmt_sb_fence      (fence),
      .ver_sb_search_c5  (search),
      .l1_lsu_drain_ready(ready),
      .ssn_commit_ssn    (commit_ssn),
      .watch_granule     (watch_granule),
      .watch_byte        (watch_byte),
      .track_pick        (track_pick),
      .write_label       (write_label),
      .free_count        (free_count)
  );

  // Watched bytes carry their label and every other byte is zero
  always_comb begin
    write = drive;
    for (int l = 0; l < LANES; l++) begin
      write[l].data = '0;
      for (int w = 0; w < 2; w++) begin
        if (drive[l].granule == watch_granule[w] && drive[l].mask[watch_byte[w]]) begin
          write[l].data[8*watch_byte[w]+:8] = write_label[w][l];
        end
      end
    end
  end

  initial begin
    clk_i = 1'b0;
    #2;
    forever #1 clk_i = ~clk_i;
  end

  function automatic obl_granule_t pick_granule();
    case ($urandom_range(
        3
    ))
      0: return watch_granule[0];
      1: return watch_granule[1];
      default: return obl_granule_t'($urandom_range(3));
    endcase
  endfunction

  initial begin
    int unsigned since_reset;
    watch_granule = '{obl_granule_t'(1), obl_granule_t'(2)};
    watch_byte    = '{3'($urandom_range(7)), 3'($urandom_range(7))};
    drive         = '0;
    fence         = 1'b0;
    search        = '0;
    ready         = '0;
    commit_ssn    = '0;
    track_pick    = '0;
    since_reset   = 0;

    // Reset falls between clock edges, as an asynchronous reset does
    rst_ni        = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Mid-traffic reset, well before a watched byte runs out of labels
      since_reset++;
      rst_ni = !(since_reset > 150 && $urandom_range(99) == 0);
      if (!rst_ni) begin
        since_reset = 0;
      end

      drive = '0;
      for (int l = 0; l < LANES; l++) begin
        drive[l].valid    = $urandom_range(2) != 0;
        drive[l].rob_id   = obl_rob_id_t'($urandom);
        drive[l].granule  = pick_granule();
        drive[l].mask     = obl_byte_mask_t'($urandom_range(255, 1));
        drive[l].ssn      = obl_ssn_t'($urandom);
        drive[l].no_merge = $urandom_range(7) == 0;
      end
      if (free_count < 2) begin
        drive[1].valid = 1'b0;
      end
      if (free_count < 1) begin
        drive[0].valid = 1'b0;
      end
      fence      = $urandom_range(15) == 0;
      ready[0]   = $urandom_range(2) != 0;
      ready[1]   = ready[0] && $urandom_range(1) != 0;
      track_pick = LANES'($urandom);
      search     = '{valid: $urandom_range(1) != 0, granule: pick_granule()};
    end

    $display("PASS store buffer harness, %0d cycles", CYCLES);
    $finish;
  end

endmodule
