[tasks]
prove
cover
lists_prove
lists_cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 18
lists_prove: mode prove
lists_prove: depth 1
lists_cover: mode cover
lists_cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
lists_prove: smtbmc bitwuzla
lists_cover: smtbmc yices

[script]
prove: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
cover: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
lists_prove: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
lists_cover: read_slang -D ISM_BUILD_FORMAL -D FORMAL -G DEEP_COVERS=1 --top ism_alloc_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_alloc_bank.sv ism_alloc.sv ism_alloc_formal.sv
prep -top ism_alloc_formal

[files]
prove: ../rtl/ism_pkg.sv
cover: ../rtl/ism_pkg.sv
lists_prove: ism_pkg.sv ../build/formal/ism_pkg_cache4.sv
lists_cover: ism_pkg.sv ../build/formal/ism_pkg_cache4.sv
../rtl/ism_check_enable.sv
../rtl/ism_look_back.sv
../rtl/ism_alloc_bank.sv
../rtl/ism_alloc.sv
ism_alloc_formal.sv
