`verilator_config

// Package constants serve every unit, and a lint top that holds only some
// units leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/hmk_pkg.sv"

// The front interface names its packet-removal strobe abort, which is a
// reserved word only for C++ and causes no clash in the generated model.
lint_off -rule SYMRSVDWORD -file "*rtl/if/hmk_front_if.sv"

// The VC allocator port of the same strobe has the same name. Verilator
// reports it once the large build gives the allocators one parameter set.
lint_off -rule SYMRSVDWORD -file "*rtl/switch/hmk_vcalloc.sv" -match "*abort*"

// Checkers hold a simulation-only flag that starts clear and is set by the
// first reset, so they stay quiet while the design state is still random.
lint_off -rule PROCASSINIT -file "*rtl/assert/*"

// next_valid says that the second staging register of a VC is also ready.
// The small-build allocator grants from valid alone, so nothing reads it yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hmk_front_if.sv" -match "*next_valid*"
