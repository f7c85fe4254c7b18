`verilator_config
// The package holds the sizes of units that are not built yet
lint_off -rule UNUSEDPARAM -file "*/nvp_pkg.sv"
// Assertions disable on the internal reset, which Verilator reports as a
// reset used both asynchronously and as data
lint_off -rule SYNCASYNCNET
