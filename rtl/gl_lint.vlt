`verilator_config

// The package holds the constants of both builds and every unit, so a build
// that leaves some of them unused is expected.
lint_off -rule UNUSEDPARAM -file "*/gl_pkg.sv"
