`verilator_config

// Shared package
// The package holds the constants of every unit, and a build of one unit uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*/mdp_pkg.sv"
