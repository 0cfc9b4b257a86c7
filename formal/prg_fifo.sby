[tasks]
depth3 prove
depth4 prove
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
depth3: read_slang -D FORMAL -D SYNTHESIS prg_fifo.sv prg_fifo_formal.sv --top prg_fifo_formal -G DEPTH=3
depth4: read_slang -D FORMAL -D SYNTHESIS prg_fifo.sv prg_fifo_formal.sv --top prg_fifo_formal -G DEPTH=4
cover: read_slang -D FORMAL -D SYNTHESIS prg_fifo.sv prg_fifo_formal.sv --top prg_fifo_formal -G DEPTH=3
prep -top prg_fifo_formal
memory_map
opt_clean

[files]
../rtl/prg_fifo.sv
prg_fifo_formal.sv
