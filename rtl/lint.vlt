`verilator_config

// Package constants serve every unit, and a lint top that holds only some
// units leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/hmk_pkg.sv"
