// Shipped RTL, packages first
rtl/obl_pkg.sv
rtl/obl_bypass_pred_pkg.sv
rtl/obl_bypass_rename_pkg.sv
rtl/obl_commit_pipe_pkg.sv
rtl/obl_load_pipe_pkg.sv
rtl/obl_store_buffer_pkg.sv
rtl/obl_verify_pkg.sv
rtl/obl_svw_pkg.sv
rtl/obl_bypass_rename.sv
rtl/obl_commit_addr.sv
rtl/obl_commit_admit.sv
rtl/obl_commit_pipe.sv
rtl/obl_commit_port.sv
rtl/obl_commit_release.sv
rtl/obl_commit_retire.sv
rtl/obl_commit_split.sv
rtl/obl_csr.sv
rtl/obl_delayed_buffer.sv
rtl/obl_evt_mark.sv
rtl/obl_load_align.sv
rtl/obl_load_lane.sv
rtl/obl_load_pipe.sv
rtl/obl_rename_decide.sv
rtl/obl_reset_sync.sv
rtl/obl_share_counters.sv
rtl/obl_share_group.sv
rtl/obl_srq.sv
rtl/obl_ssbf.sv
rtl/obl_ssn_alloc.sv
rtl/obl_stamp_table.sv
rtl/obl_store_buffer.sv
rtl/obl_store_log.sv
rtl/obl_svw.sv
rtl/obl_svw_sweep.sv
rtl/obl_ram_sp.sv
rtl/obl_pred_train_queue.sv
rtl/obl_pred_table.sv
rtl/obl_bypass_pred.sv
rtl/obl_top.sv
rtl/obl_verify.sv
rtl/obl_verify_forward.sv
rtl/obl_verify_merge.sv
rtl/obl_verify_port.sv
