[tasks]
queue
order
cover

[options]
queue: mode prove
queue: depth 5
order: mode prove
order: depth 3
cover: mode cover
cover: depth 14
multiclock off

[engines]
queue: smtbmc yices
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
queue: read_slang -D FORMAL --top obl_store_buffer_formal obl_pkg.sv obl_store_buffer_pkg.sv obl_store_buffer.sv obl_store_buffer_formal.sv
order: read_slang -D FORMAL -G SB_ENTRIES=4 --top obl_store_buffer_formal obl_pkg.sv obl_store_buffer_pkg.sv obl_store_buffer.sv obl_store_buffer_formal.sv
cover: read_slang -D FORMAL -G SB_ENTRIES=4 --top obl_store_buffer_formal obl_pkg.sv obl_store_buffer_pkg.sv obl_store_buffer.sv obl_store_buffer_formal.sv
prep -top obl_store_buffer_formal
queue: chformal -assert -remove */g_watch* */g_port* */a_labels */a_track

[files]
../rtl/obl_pkg.sv
../rtl/obl_store_buffer_pkg.sv
../rtl/obl_store_buffer.sv
obl_store_buffer_formal.sv
