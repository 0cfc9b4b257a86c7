[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 5
wide: mode prove
wide: depth 5
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: smtbmc bitwuzla
wide: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_oot.sv prg_oot_formal.sv --top prg_oot_formal
cover: read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_oot.sv prg_oot_formal.sv --top prg_oot_formal
wide: read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_oot.sv prg_oot_formal.sv --top prg_oot_formal -G OPEN_ORDERS=16
prep -top prg_oot_formal
memory_map
opt_clean

[files]
../rtl/prg_pkg.sv
model/prg_ram_1r1w.sv
../rtl/prg_oot.sv
prg_oot_formal.sv
