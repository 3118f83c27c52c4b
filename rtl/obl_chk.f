// Bound checker modules
rtl/obl_bypass_rename_chk.sv
rtl/obl_commit_pipe_chk.sv
rtl/obl_csr_chk.sv
rtl/obl_delayed_buffer_chk.sv
rtl/obl_evt_mark_chk.sv
rtl/obl_load_lane_chk.sv
rtl/obl_load_pipe_chk.sv
rtl/obl_share_counters_chk.sv
rtl/obl_ssn_alloc_chk.sv
rtl/obl_store_buffer_chk.sv
rtl/obl_svw_chk.sv
rtl/obl_verify_chk.sv
rtl/obl_pred_table_chk.sv
rtl/obl_bypass_pred_chk.sv
