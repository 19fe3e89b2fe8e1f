`verilator_config
// Package constants are shared by every unit and each unit uses only some.
lint_off -rule UNUSEDPARAM -file "*gv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_curve_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_ntt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_ntt_field_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_secded_pkg.sv"
// Assertions disable on the reset net, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
