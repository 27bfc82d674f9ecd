`verilator_config

// FK_ASSERT disables concurrent assertions with the asynchronous reset, which Verilator
// reports as a reset used in a synchronous context; the logic itself never does so
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// fk_pkg carries the whole specification's constants, not all of which the RTL reads
lint_off -rule UNUSEDPARAM -file "*rtl/fk_pkg.sv"
