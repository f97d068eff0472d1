`verilator_config

// package constants are shared by every unit and build, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/nks_pkg.sv"

// disable iff in the assertions samples rst_n at the clock, while the logic uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/nks_*.sv" -match "*'rst_n'*"

// the engine's package constants are shared by every unit and build, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/nks_qrd_pkg.sv"

// the estimator's package constants and tables are shared by every unit and build, so each build leaves some unread
lint_off -rule UNUSEDPARAM -file "*rtl/nks_dmrs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/nks_dmrs_tables_pkg.sv"
