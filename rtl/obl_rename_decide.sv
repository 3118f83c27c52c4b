// RN2 outcome of one predicted load

module obl_rename_decide
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
(
    // The slot fields of the probe are used by the parent
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_load_probe_t                           probe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  obl_size_e                                 load_size,
    input  logic                                      load_is_fp,
    input  logic               [GRANULE_OFFSET_W-1:0] load_offset,
    input  obl_ssn_t                                  commit_ssn,
    input  obl_ssn_t                                  drained_ssn,
    input  logic                                      share_full,
    output logic                                      candidate,
    output obl_load_decision_t                        decision
);

  logic [  GRANULE_OFFSET_W:0] load_bytes;
  logic [  GRANULE_OFFSET_W:0] store_bytes;
  logic [GRANULE_OFFSET_W-1:0] load_low_mask;
  logic [GRANULE_OFFSET_W-1:0] store_low_mask;
  logic [  GRANULE_OFFSET_W:0] load_end;
  logic [  GRANULE_OFFSET_W:0] store_end;
  logic                        load_misaligned;
  logic                        store_misaligned;
  logic                        within_store;
  logic                        store_atomic;
  logic                        narrow;
  logic                        delayed;

  // Byte ranges inside the granule, by immediate
  assign load_bytes = obl_size_bytes(load_size);
  assign store_bytes = obl_size_bytes(probe.store.size);
  assign load_low_mask = GRANULE_OFFSET_W'(load_bytes - 1'b1);
  assign store_low_mask = GRANULE_OFFSET_W'(store_bytes - 1'b1);
  assign load_end = {1'b0, load_offset} + load_bytes;
  assign store_end = {1'b0, probe.store.offset} + store_bytes;
  assign load_misaligned = (load_offset & load_low_mask) != '0;
  assign store_misaligned = (probe.store.offset & store_low_mask) != '0;
  assign within_store = load_offset >= probe.store.offset && load_end <= store_end;
  assign store_atomic = probe.store.kind == OBL_KIND_AMO || probe.store.kind == OBL_KIND_SC;
  assign narrow = load_size != OBL_SIZE_D;

  // Rows of the table that turn a predicted in-flight store into a delayed load
  assign delayed = probe.confidence < CONF_W'(BYPASS_CONF_MIN) || store_atomic ||
                   probe.store.is_fp != load_is_fp || load_misaligned || store_misaligned ||
                   !within_store || (narrow && load_is_fp);

  always_comb begin
    candidate           = 1'b0;
    decision            = '0;
    decision.outcome    = OBL_OUTCOME_NORMAL;
    decision.bypass_tag = probe.store.data_tag;
    decision.shift      = load_offset - probe.store.offset;

    if (!probe.valid || !probe.predicted || !obl_ssn_newer(probe.pred_ssn, drained_ssn)) begin
      decision.outcome = OBL_OUTCOME_NORMAL;
    end else if (!obl_ssn_newer(probe.pred_ssn, commit_ssn) || delayed) begin
      decision.outcome = OBL_OUTCOME_DELAYED;
    end else begin
      candidate = 1'b1;
      if (share_full) begin
        decision.outcome = OBL_OUTCOME_DELAYED;
      end else begin
        decision.bypass  = 1'b1;
        decision.outcome = narrow ? OBL_OUTCOME_EXTRACT : OBL_OUTCOME_DIRECT;
      end
    end
  end

endmodule
