[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 6
wide: mode prove
wide: depth 6
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc yices
wide: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_ledger.sv prg_ledger_formal.sv --top prg_ledger_formal
cover: read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_ledger.sv prg_ledger_formal.sv --top prg_ledger_formal
wide: read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_ledger.sv prg_ledger_formal.sv --top prg_ledger_formal -G ACCOUNTS=4 -G INSTRUMENTS=8
prep -top prg_ledger_formal
memory_map
opt_clean

[files]
../rtl/prg_pkg.sv
model/prg_ram_1r1w.sv
../rtl/prg_ledger.sv
prg_ledger_formal.sv
