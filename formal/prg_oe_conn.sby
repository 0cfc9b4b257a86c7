[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_oe_pkg.sv prg_oe_conn_timer.sv prg_oe_conn.sv prg_oe_conn_formal.sv --top prg_oe_conn_formal
prep -top prg_oe_conn_formal
memory_map
opt_clean

[files]
../rtl/prg_oe_pkg.sv
../rtl/prg_oe_conn_timer.sv
../rtl/prg_oe_conn.sv
prg_oe_conn_formal.sv
