// Store buffer entry, shared by the buffer and its checker

package obl_store_buffer_pkg;

  import obl_pkg::*;

  typedef struct packed {
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
    obl_ssn_t       first_ssn;
    obl_ssn_t       last_ssn;
  } obl_sb_entry_t;

endpackage
