[tasks]
ownership
token
cover

[options]
ownership: mode bmc
ownership: depth 19
token: mode bmc
token: depth 16
cover: mode cover
cover: depth 16
timeout 400

[engines]
ownership: abc bmc3
token: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS prg_pkg.sv prg_ram_1r1w.sv prg_oot.sv prg_oot_formal.sv --top prg_oot_formal
prep -top prg_oot_formal
ownership: chformal -assert -remove prg_oot_formal/live_token_is_duplicate prg_oot_formal/report_matches_live_token prg_oot_formal/report_sees_leaves prg_oot_formal/report_outcome_counted prg_oot_formal/report_key_of_owner
token: chformal -assert -remove prg_oot_formal/written_tags_unique prg_oot_formal/forwarded_tags_unique
memory_map
opt_clean

[files]
../rtl/prg_pkg.sv
model/prg_ram_1r1w.sv
../rtl/prg_oot.sv
prg_oot_formal.sv
