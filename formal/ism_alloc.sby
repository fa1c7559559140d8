[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 8

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_formal ism_pkg.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
prep -top ism_alloc_formal

[files]
../rtl/ism_pkg.sv
../rtl/ism_alloc_bank.sv
../rtl/ism_alloc.sv
ism_alloc_formal.sv
