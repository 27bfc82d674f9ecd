`verilator_config

// the testbench's own lines are not counted, as coverage is reported on the RTL only
coverage_off -file "*dv/*"

// testbench tasks that wait on the clock are kept out of line, so each is compiled once and
// not in every caller; they read and drive the testbench's signals, which Verilator reports
lint_off -rule IMPURE -file "*dv/*"
