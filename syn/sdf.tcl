# Routed delays of one unit at one corner, for gate-level simulation

# LOAD
foreach lib $::env(PRG_SDF_LIBS) {
  read_liberty $lib
}
read_db $::env(PRG_SDF_RESULTS)/6_final.odb
read_sdc $::env(PRG_SDF_RESULTS)/6_final.sdc
read_spef $::env(PRG_SDF_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

# SLACK AT THIS CORNER
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

# DELAYS
write_sdf -digits 3 -no_timestamp $::env(PRG_SDF_FILE)
