// Types shared by the verify unit and its submodules

package obl_verify_pkg;

  import obl_pkg::*;

  // Verify keeps its own copy of C5 to C7
  localparam int unsigned VER_STAGES = 3;
  localparam int unsigned NOTED_STORES = 3 * COMMIT_STORE_LANES;
  localparam int unsigned LANE_W = $clog2(COMMIT_LOAD_LANES);

  typedef enum logic [1:0] {
    VER_C5 = 2'd0,
    VER_C6 = 2'd1,
    VER_C7 = 2'd2
  } ver_stage_e;

  // Load lane as it moves through C5 to C7
  typedef struct packed {
    logic                        valid;
    obl_rob_id_t                 rob_id;
    logic                        oldest;
    logic                        fault;
    obl_granule_t                granule;
    logic [GRANULE_OFFSET_W-1:0] offset;
    obl_size_e                   size;
    logic                        is_unsigned;
    logic                        is_fp;
    obl_data_t                   value;
  } ver_load_t;

  // Re-execution state of a load lane
  typedef struct packed {
    logic              need;
    obl_reexec_cause_e cause;
    logic              done;
    logic              miss;
    obl_data_t         data;
  } ver_result_t;

  // SVW view of a load taken at the end of C4, input of the filter decision
  typedef struct packed {
    obl_ssn_t                    ssbf_ssn;
    obl_evt_t                    stamp;
    obl_sal_entry_t              sal;
    obl_ssn_t                    ref_ssn;
    obl_evt_t                    ref_evt;
    logic                        aged;
    obl_outcome_e                outcome;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] bypass_shift;
    obl_byte_mask_t              mask;
  } ver_svw_view_t;

  // Older store bytes noted when a re-execution read is issued
  typedef struct packed {
    obl_byte_mask_t mask;
    obl_data_t      data;
  } ver_noted_t;

  // Commit port read in flight, answered in the next cycle
  typedef struct packed {
    logic              valid;
    logic              retry;
    logic [LANE_W-1:0] lane;
    ver_stage_e        stage;
  } ver_read_t;

  // Byte offset of the lowest byte a store wrote
  function automatic logic [GRANULE_OFFSET_W-1:0] ver_lowest_byte(obl_byte_mask_t mask);
    logic [GRANULE_OFFSET_W-1:0] lowest;
    lowest = '0;
    for (int b = GRANULE_BYTES - 1; b >= 0; b--) begin
      if (mask[b]) lowest = GRANULE_OFFSET_W'(b);
    end
    return lowest;
  endfunction

  // Bypass check. The load keeps the register it took at rename only when its
  // predicted store is still the last one to its SSBF entry and the log shows
  // that store alone wrote every byte of the load at the shift rename used.
  // The stamp compare against the log's evt keeps a bypassing load from
  // returning a value older than one another core wrote since (review S1).
  // A direct mapping hands over all 64 register bits, so it also needs a
  // full-granule load. The references in the view are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ver_bypass_pass(ver_svw_view_t view, obl_granule_t granule,
                                           logic [GRANULE_OFFSET_W-1:0] offset);
    /* verilator lint_on UNUSEDSIGNAL */
    logic shift_ok;
    logic width_ok;
    shift_ok = view.bypass_shift == offset - ver_lowest_byte(view.sal.mask);
    width_ok = view.outcome == OBL_OUTCOME_EXTRACT || view.mask == '1;
    return view.ssbf_ssn == view.pred_ssn && view.sal.valid && !view.sal.split &&
        view.sal.granule == granule && (view.mask & ~view.sal.mask) == '0 && shift_ok &&
        width_ok && !obl_ssn_newer(
        view.stamp, view.sal.evt
    );
  endfunction

  // Filter decision. A load that read the cache keeps its value when no store
  // of this core to its granule committed after its ref and no invalidation
  // or eviction of its line was seen after its evt. An aged load may have read
  // L1 two event blocks ago, where the 16-bit stamp compare is no longer
  // exact, so it re-executes whatever the stamp says. The SSBF term is named
  // first, then age, then the stamp.
  function automatic obl_reexec_cause_e ver_filter_cause(ver_svw_view_t view, obl_granule_t granule,
                                                         logic [GRANULE_OFFSET_W-1:0] offset,
                                                         logic reexec_all);
    logic cache_read;
    cache_read = view.outcome == OBL_OUTCOME_NORMAL || view.outcome == OBL_OUTCOME_DELAYED;
    if (reexec_all) return OBL_REEXEC_FORCED;
    if (!cache_read)
      return ver_bypass_pass(view, granule, offset) ? OBL_REEXEC_NONE : OBL_REEXEC_BYPASS;
    if (obl_ssn_newer(view.ssbf_ssn, view.ref_ssn)) return OBL_REEXEC_SSBF;
    if (view.aged) return OBL_REEXEC_AGED;
    if (obl_ssn_newer(view.stamp, view.ref_evt)) return OBL_REEXEC_STAMP;
    return OBL_REEXEC_NONE;
  endfunction

  function automatic logic ver_filter_reexec(ver_svw_view_t view, obl_granule_t granule,
                                             logic [GRANULE_OFFSET_W-1:0] offset, logic reexec_all);
    return ver_filter_cause(view, granule, offset, reexec_all) != OBL_REEXEC_NONE;
  endfunction

  // Training view of a load lane, carried from C5 to the verdict
  typedef struct packed {
    obl_ssn_t ssn;
    logic     logged;
  } ver_train_t;

endpackage
