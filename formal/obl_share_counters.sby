[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top obl_share_counters_formal obl_pkg.sv obl_bypass_rename_pkg.sv obl_share_group.sv obl_share_counters.sv obl_share_counters_formal.sv
prep -top obl_share_counters_formal

[files]
../rtl/obl_pkg.sv
../rtl/obl_bypass_rename_pkg.sv
../rtl/obl_share_group.sv
../rtl/obl_share_counters.sv
obl_share_counters_formal.sv
