[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D ISM_BUILD_FORMAL -D FORMAL --top ism_queue_formal ism_pkg.sv ism_check_enable.sv ism_look_back.sv ism_sram_1rw.sv ism_sram_1r1w.sv ism_queue_enqueue.sv ism_queue_place.sv ism_queue_grant.sv ism_queue_heads.sv ism_queue_flush.sv ism_queue_copy_pool.sv ism_queue_copy_store.sv ism_queue_cut_through.sv ism_queue_frame_state.sv ism_queue_release.sv ism_queue_state_part.sv ism_queue.sv ism_queue_formal.sv
prep -top ism_queue_formal
# Map the copy pool's list counts, which read one word through an address taken from the
# other, so that the solver's model has no false loop through a memory cell
memory_map ism_queue_formal/*u_pool.list_count_r
opt_clean

[files]
../rtl/ism_pkg.sv
../rtl/ism_check_enable.sv
../rtl/ism_look_back.sv
../rtl/ism_sram_1rw.sv
../rtl/ism_sram_1r1w.sv
../rtl/ism_queue_enqueue.sv
../rtl/ism_queue_place.sv
../rtl/ism_queue_grant.sv
../rtl/ism_queue_heads.sv
../rtl/ism_queue_flush.sv
../rtl/ism_queue_copy_pool.sv
../rtl/ism_queue_copy_store.sv
../rtl/ism_queue_cut_through.sv
../rtl/ism_queue_frame_state.sv
../rtl/ism_queue_release.sv
../rtl/ism_queue_state_part.sv
../rtl/ism_queue.sv
ism_queue_formal.sv
