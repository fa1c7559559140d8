// Lint waivers

// Every lint_off line ends with a comment that gives its reason, for example
// lint_off -rule UNUSEDPARAM -file "*/rtl/ism_pkg.sv" -match "*NAME*"  // reason
`verilator_config
