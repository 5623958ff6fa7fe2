// Lint waivers, one reason each
`verilator_config

// The package holds the constants of every unit, and each shipped build uses
// only its own share of them.
lint_off -rule UNUSEDPARAM -file "*/dif_pkg.sv"
