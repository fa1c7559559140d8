[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_power_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_power.sv ism_power_formal.sv
prep -top ism_power_formal

[files]
../rtl/ism_pkg.sv
../rtl/ism_check_enable.sv
../rtl/ism_look_back.sv
../rtl/ism_power.sv
ism_power_formal.sv
