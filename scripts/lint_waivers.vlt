`verilator_config

// Packages hold the constants of every build, and the model and testbenches
// read some that no build of the RTL uses.
lint_off -rule UNUSEDPARAM -file "*/mth_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/mth_*_pkg.sv"
