[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 16
timeout 400

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_oot.sv prg_oot_formal.sv --top prg_oot_formal
prep -top prg_oot_formal
memory_map
opt_clean

[files]
../rtl/prg_pkg.sv
model/prg_ram_1r1w.sv
../rtl/prg_oot.sv
prg_oot_formal.sv
