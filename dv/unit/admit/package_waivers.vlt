`verilator_config
// The shared package names a struct field abort, which Verilator flags as a C++ word
lint_off -rule SYMRSVDWORD -file "*rtl/ism_pkg.sv"
// Linted alone, the admission unit reads only some of the package's sizes and types
lint_off -rule UNUSEDPARAM -file "*rtl/ism_pkg.sv"
