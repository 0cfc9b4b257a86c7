[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_oe_pkg.sv prg_oe_txframe_out.sv prg_oe_txframe_out_formal.sv --top prg_oe_txframe_out_formal
prep -top prg_oe_txframe_out_formal
memory_map
opt_clean

[files]
../rtl/prg_oe_pkg.sv
../rtl/prg_oe_txframe_out.sv
prg_oe_txframe_out_formal.sv
