`verilator_config
// The shared package names a struct field abort, which Verilator flags as a C++ word
lint_off -rule SYMRSVDWORD -file "*/rtl/ism_pkg.sv"
// Linted alone, the unit leaves most package sizes unused, which the full top reads
lint_off -rule UNUSEDPARAM -file "*rtl/ism_pkg.sv"
