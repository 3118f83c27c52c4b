// Bound checkers of the bypass predictor
rtl/obl_pred_table_chk.sv
rtl/obl_bypass_pred_chk.sv
