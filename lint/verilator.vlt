`verilator_config

// The last synchronizer stage is the asynchronous reset of every unit, which is the job of this module.
lint_off -rule SYNCASYNCNET -file "*rtl/prim/qd_rst_sync.sv"

// Packages also serve the testbenches and checkers, which use parameters that the RTL does not.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
