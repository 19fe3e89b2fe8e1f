`verilator_config
// Package constants are shared by every unit and each unit uses only some.
lint_off -rule UNUSEDPARAM -file "*gv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_curve_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_ntt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_ntt_field_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*gv_secded_pkg.sv"
// The synchronizer's register drives every asynchronous reset. Verilator counts
// its own shift and the assertions' disable on the reset net as synchronous uses.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/gv_rst_sync.sv" -match "*u_rst_sync.sync_q'"
