// Bypass predictor, built on its own until it is connected in obl_top (needs obl_pkg.sv first)
rtl/obl_bypass_pred_pkg.sv
rtl/obl_ram_sp.sv
rtl/obl_pred_train_queue.sv
rtl/obl_pred_table.sv
rtl/obl_bypass_pred.sv
