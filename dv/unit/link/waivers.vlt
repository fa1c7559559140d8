`verilator_config
// The package field tx_user_t.abort matches a C++ library name; Verilator renames it, which is harmless
lint_off -rule SYMRSVDWORD -file "*/rtl/ism_pkg.sv"
