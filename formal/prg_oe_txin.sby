[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 13
cover: mode cover
cover: depth 12
timeout 600

[engines]
bounded: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_oe_pkg.sv prg_fifo.sv prg_oe_txin.sv prg_oe_txin_formal.sv --top prg_oe_txin_formal
prep -top prg_oe_txin_formal
memory_map
opt_clean

[files]
../rtl/prg_oe_pkg.sv
../rtl/prg_fifo.sv
../rtl/prg_oe_txin.sv
prg_oe_txin_formal.sv
