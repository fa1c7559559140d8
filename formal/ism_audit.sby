[tasks]
bmc
deep_bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
deep_bmc: mode bmc
deep_bmc: depth 14
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
deep_bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_audit_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_sram_1r1w.sv ism_audit_bank.sv ism_audit_scan.sv ism_audit.sv ism_audit_formal.sv
deep_bmc: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_audit_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_sram_1r1w.sv ism_audit_bank.sv ism_audit_scan.sv ism_audit.sv ism_audit_formal.sv
cover: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_audit_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_sram_1r1w.sv ism_audit_bank.sv ism_audit_scan.sv ism_audit.sv ism_audit_formal.sv
prep -top ism_audit_formal

[files]
../rtl/ism_pkg.sv
../rtl/ism_csr_pkg.sv
../rtl/ism_check_enable.sv
../rtl/ism_sram_1r1w.sv
../rtl/ism_audit_bank.sv
../rtl/ism_audit_scan.sv
../rtl/ism_audit.sv
ism_audit_formal.sv
