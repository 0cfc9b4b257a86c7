[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_ram_1r1w.sv prg_fifo.sv prg_oe_rxfifo.sv prg_oe_rxfifo_formal.sv --top prg_oe_rxfifo_formal
prep -top prg_oe_rxfifo_formal
memory_map
opt_clean

[files]
model/prg_ram_1r1w.sv
../rtl/prg_fifo.sv
../rtl/prg_oe_rxfifo.sv
prg_oe_rxfifo_formal.sv
