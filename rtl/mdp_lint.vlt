`verilator_config

// Shared package
// The package holds the constants of every unit, and a build of one unit uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*/mdp_pkg.sv"

// Register map package
// The register file's modules share the map's constants, and lint of a top
// that reads the whole file list elaborates the package with none of them in use.
lint_off -rule UNUSEDPARAM -file "*/mdp_regs_pkg.sv"
