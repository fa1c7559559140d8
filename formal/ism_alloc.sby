[tasks]
bmc
cover
cover_deep
induction

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 14
cover_deep: mode cover
cover_deep: depth 40
induction: mode prove
induction: depth 1

[engines]
bmc: abc bmc3
cover: smtbmc yices
cover_deep: smtbmc yices
induction: smtbmc yices

[script]
bmc: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
cover: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
cover_deep: read_slang -D ISM_BUILD_FORMAL -D FORMAL -G DEEP_COVERS=1 --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
induction: read_slang -D ISM_BUILD_FORMAL -D FORMAL -G PROVE_BANK=0 --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
prep -top ism_alloc_formal

[files]
../rtl/ism_pkg.sv
../rtl/ism_check_enable.sv
../rtl/ism_alloc_bank.sv
../rtl/ism_alloc.sv
ism_alloc_formal.sv
