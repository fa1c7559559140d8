`verilator_config

// Waivers for the bank unit test build
lint_off -rule SYMRSVDWORD -file "*/rtl/ism_pkg.sv" -match "*abort*"  // tx_user_t field name, renamed in the C++ model
