[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_egress.sv prg_egress_formal.sv --top prg_egress_formal
prep -top prg_egress_formal
memory_map
opt_clean

[files]
../rtl/prg_pkg.sv
../rtl/prg_egress.sv
prg_egress_formal.sv
