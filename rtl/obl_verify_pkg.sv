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
    logic      need;
    logic      done;
    logic      miss;
    obl_data_t data;
  } ver_result_t;

  // SVW view of a load taken at the end of C4, input of the filter decision
  typedef struct packed {
    obl_ssn_t                    ssbf_ssn;
    obl_evt_t                    stamp;
    obl_sal_entry_t              sal;
    obl_ssn_t                    ref_ssn;
    obl_evt_t                    ref_evt;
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

  // Load bytes at offset, truncated and extended to 64 bits. FP loads
  // narrower than 8 bytes are NaN-boxed, so every bit above them is one.
  function automatic obl_data_t ver_extract(obl_data_t granule_data,
                                            logic [GRANULE_OFFSET_W-1:0] offset, obl_size_e size,
                                            logic is_unsigned, logic is_fp);
    obl_data_t shifted;
    logic      fill;
    shifted = granule_data >> {offset, 3'b000};
    case (size)
      OBL_SIZE_B: begin
        fill = is_fp || (shifted[7] && !is_unsigned);
        return {{56{fill}}, shifted[7:0]};
      end
      OBL_SIZE_H: begin
        fill = is_fp || (shifted[15] && !is_unsigned);
        return {{48{fill}}, shifted[15:0]};
      end
      OBL_SIZE_W: begin
        fill = is_fp || (shifted[31] && !is_unsigned);
        return {{32{fill}}, shifted[31:0]};
      end
      default: return shifted;
    endcase
  endfunction

  // SVW filter for one load. A load that read the cache keeps its value when
  // no store of this core to its granule committed after its ref and no
  // invalidation or eviction of its line was seen after its evt. Bypassing
  // loads always re-execute until bypass outcomes are produced at rename.
  function automatic logic ver_filter_reexec(obl_outcome_e outcome, obl_ssn_t ssbf_ssn,
                                             obl_ssn_t ref_ssn, obl_evt_t stamp, obl_evt_t ref_evt,
                                             logic reexec_all);
    logic cache_read;
    cache_read = outcome == OBL_OUTCOME_NORMAL || outcome == OBL_OUTCOME_DELAYED;
    return reexec_all || !cache_read || obl_ssn_newer(
        ssbf_ssn, ref_ssn
    ) || obl_ssn_newer(
        stamp, ref_evt
    );
  endfunction

endpackage
