`verilator_config
// Instrumented files
// Only the design files of rtl/ are counted, so the testbenches and the bound
// checkers are built without line coverage to keep the models small. The cover
// points of dv/coverage stay on.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "rtl/obl_*_chk.sv"
