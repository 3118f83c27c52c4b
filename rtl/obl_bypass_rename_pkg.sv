// Bypass rename records shared by its submodules

package obl_bypass_rename_pkg;

  import obl_pkg::*;

  localparam int unsigned STORE_RANK_W = $clog2(RENAME_STORES);
  localparam int unsigned BYPASS_CONF_MIN = 3;

  typedef logic [SHARE_COUNT_W-1:0] obl_share_count_t;

  // One SRQ entry
  typedef struct packed {
    obl_preg_t                   data_tag;
    obl_size_e                   size;
    logic [GRANULE_OFFSET_W-1:0] offset;
    obl_kind_e                   kind;
    logic                        is_fp;
  } obl_srq_entry_t;

  // One load of the group as it leaves RN1
  typedef struct packed {
    logic           valid;
    obl_slot_t      slot;
    logic           predicted;
    obl_conf_t      confidence;
    obl_ssn_t       pred_ssn;
    logic           in_group;
    obl_slot_t      store_slot;
    obl_srq_entry_t store;
  } obl_load_probe_t;

  // RN2 decision for one load
  typedef struct packed {
    obl_outcome_e                outcome;
    logic                        bypass;
    obl_preg_t                   bypass_tag;
    logic [GRANULE_OFFSET_W-1:0] shift;
  } obl_load_decision_t;

endpackage
