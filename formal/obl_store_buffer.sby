[tasks]
queue
order
cover

[options]
queue: mode prove
queue: depth 5
order: mode bmc
order: depth 6
cover: mode cover
cover: depth 8
multiclock off

[engines]
queue: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top obl_store_buffer_formal obl_pkg.sv obl_store_buffer_pkg.sv obl_store_buffer.sv obl_store_buffer_formal.sv
prep -top obl_store_buffer_formal
queue: chformal -assert -remove */g_watch* */g_port*

[files]
../rtl/obl_pkg.sv
../rtl/obl_store_buffer_pkg.sv
../rtl/obl_store_buffer.sv
obl_store_buffer_formal.sv
