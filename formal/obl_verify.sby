[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
multiclock off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top obl_verify_formal obl_pkg.sv obl_verify_pkg.sv obl_verify_forward.sv obl_verify_merge.sv obl_verify_port.sv obl_verify.sv obl_verify_env_formal.sv obl_verify_regs_formal.sv obl_verify_formal.sv
prep -top obl_verify_formal

[files]
../rtl/obl_pkg.sv
../rtl/obl_verify_pkg.sv
../rtl/obl_verify_forward.sv
../rtl/obl_verify_merge.sv
../rtl/obl_verify_port.sv
../rtl/obl_verify.sv
obl_verify_env_formal.sv
obl_verify_regs_formal.sv
obl_verify_formal.sv
