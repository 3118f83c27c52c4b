rtl/obl_pkg.sv
-f rtl/obl_bypass_pred.f
-f rtl/obl_bypass_pred_chk.f
