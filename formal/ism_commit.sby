[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla

cover: smtbmc yices

[script]
read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_commit_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_csr_sum.sv ism_csr_settings.sv ism_admit_candidate.sv ism_commit_formal.sv
prep -top ism_commit_formal

[files]
ism_pkg.sv ../build/formal/ism_pkg_margin0.sv
../rtl/ism_csr_pkg.sv
../rtl/ism_check_enable.sv
../rtl/ism_csr_sum.sv
../rtl/ism_csr_settings.sv
../rtl/ism_admit_candidate.sv
ism_commit_formal.sv
