`verilator_config
// reset is asynchronous in the logic and a disable condition in the assertions
lint_off -rule SYNCASYNCNET
// the package holds the constants of every build, and one build uses only its own
lint_off -rule UNUSEDPARAM -file "*/svl2_pkg.sv"
