`verilator_config
// The shared package names a struct field abort, which Verilator flags as a C++ word
lint_off -rule SYMRSVDWORD -file "*/rtl/ism_pkg.sv"
