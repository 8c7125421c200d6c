`verilator_config

// Package constants serve every unit, and a lint top that holds only some
// units leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/hmk_pkg.sv"

// The front interface names its packet-removal strobe abort, which is a
// reserved word only for C++ and causes no clash in the generated model.
lint_off -rule SYMRSVDWORD -file "*rtl/if/hmk_front_if.sv"
