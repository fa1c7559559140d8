[tasks]
prove
cover
sleep_prove

[options]
prove: mode prove
prove: depth 3
sleep_prove: mode prove
sleep_prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
sleep_prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_reclaim_share_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_look_back.sv ism_secded_encode.sv ism_secded_decode.sv ism_sram_1rw.sv ism_link_inject.sv ism_link_scrub.sv ism_light_sleep.sv ism_link_bank.sv ism_link.sv ism_reclaim_share_formal.sv
cover: read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_reclaim_share_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_look_back.sv ism_secded_encode.sv ism_secded_decode.sv ism_sram_1rw.sv ism_link_inject.sv ism_link_scrub.sv ism_light_sleep.sv ism_link_bank.sv ism_link.sv ism_reclaim_share_formal.sv
sleep_prove: read_slang -D ISM_BUILD_FORMAL -D FORMAL -G SHARE_ONE_SLEEP=1 --top ism_reclaim_share_formal ism_pkg.sv ism_csr_pkg.sv ism_check_enable.sv ism_look_back.sv ism_secded_encode.sv ism_secded_decode.sv ism_sram_1rw.sv ism_link_inject.sv ism_link_scrub.sv ism_light_sleep.sv ism_link_bank.sv ism_link.sv ism_reclaim_share_formal.sv
prep -top ism_reclaim_share_formal

[files]
../rtl/ism_pkg.sv
../rtl/ism_csr_pkg.sv
../rtl/ism_check_enable.sv
../rtl/ism_look_back.sv
../rtl/ism_secded_encode.sv
../rtl/ism_secded_decode.sv
../rtl/ism_sram_1rw.sv
ism_link_inject.sv ../build/formal/stripped/ism_link_inject.sv
ism_link_scrub.sv ../build/formal/stripped/ism_link_scrub.sv
ism_light_sleep.sv ../build/formal/stripped/ism_light_sleep.sv
ism_link_bank.sv ../build/formal/stripped/ism_link_bank.sv
ism_link.sv ../build/formal/stripped/ism_link.sv
ism_reclaim_share_formal.sv
