// Load pipe internal types

package obl_load_pipe_pkg;
  import obl_pkg::*;

  // Op as it moves from LD1 to LD2
  typedef struct packed {
    obl_rob_id_t                 rob_id;
    logic                        reentry;
    logic                        split_high;
    logic                        is_extract;
    obl_size_e                   size;
    logic                        is_unsigned;
    logic                        is_fp;
    obl_preg_t                   dest_tag;
    logic                        delayed;
    logic                        refetch;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] extract_shift;
  } obl_ld_op_t;

  // Low half of a split load, held from its LD2 cycle to the high half's
  typedef struct packed {
    logic           tlb_miss;
    logic           fault;
    obl_exc_cause_e cause;
    logic           l1_miss;
    obl_data_t      data;
  } obl_ld_low_half_t;

  // Parked delayed load
  typedef struct packed {
    obl_rob_id_t rob_id;
    obl_size_e   size;
    logic        is_unsigned;
    logic        is_fp;
    obl_preg_t   dest_tag;
    obl_ssn_t    pred_ssn;
    obl_vaddr_t  vaddr;
  } obl_dlb_entry_t;

  // A branch squash kills younger ops and a full flush kills every op in the pipes
  function automatic logic obl_ld_killed(logic squash_valid, obl_rob_id_t squash_rob_id,
                                         logic flush_valid, obl_rob_id_t rob_id);
    return flush_valid || (squash_valid && obl_rob_older(squash_rob_id, rob_id));
  endfunction

  // The access runs past the end of its granule
  function automatic logic obl_ld_crosses(logic [GRANULE_OFFSET_W-1:0] offset, obl_size_e size);
    return ({1'b0, offset} + obl_size_bytes(size)) > (GRANULE_OFFSET_W + 1)'(GRANULE_BYTES);
  endfunction

  // The older of two sequence numbers or event counts
  function automatic obl_ssn_t obl_ld_older_count(obl_ssn_t a, obl_ssn_t b);
    return obl_ssn_newer(a, b) ? b : a;
  endfunction

endpackage
