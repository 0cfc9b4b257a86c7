`verilator_config
// A unit built alone leaves the package constants of the other units unused.
lint_off -rule UNUSEDPARAM -file "*rtl/prg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/prg_oe_pkg.sv"
