[tasks]
prove
lists_prove
lists_cover

[options]
prove: mode prove
prove: depth 1
lists_prove: mode prove
lists_prove: depth 1
lists_cover: mode cover
lists_cover: depth 30

[engines]
prove: smtbmc bitwuzla
lists_prove: smtbmc bitwuzla
lists_cover: smtbmc yices

[script]
read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_bank_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_alloc_bank.sv ism_alloc_bank_formal.sv
prep -top ism_alloc_bank_formal

[files]
prove: ../rtl/ism_pkg.sv
lists_prove: ism_pkg.sv ../build/formal/ism_pkg_cache4.sv
lists_cover: ism_pkg.sv ../build/formal/ism_pkg_cache4.sv
../rtl/ism_check_enable.sv
../rtl/ism_look_back.sv
../rtl/ism_alloc_bank.sv
ism_alloc_bank_formal.sv
