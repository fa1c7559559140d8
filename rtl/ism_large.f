rtl/ism_pkg.sv
rtl/ism_csr_pkg.sv
rtl/ism_admit.sv
rtl/ism_admit_uncharged.sv
rtl/ism_admit_candidate.sv
rtl/ism_admit_charge.sv
rtl/ism_admit_return.sv
rtl/ism_admit_sum_tree.sv
rtl/ism_admit_threshold.sv
rtl/ism_alloc.sv
rtl/ism_audit.sv
rtl/ism_audit_bank.sv
rtl/ism_audit_scan.sv
rtl/ism_alloc_bank.sv
rtl/ism_bank.sv
rtl/ism_bank_arbiter.sv
rtl/ism_bank_return.sv
rtl/ism_bank_return_group.sv
rtl/ism_bank_slice.sv
rtl/ism_check_enable.sv
rtl/ism_look_back.sv
rtl/ism_clock_gate.sv
rtl/ism_csr.sv
rtl/ism_csr_apb.sv
rtl/ism_csr_bridge.sv
rtl/ism_csr_events.sv
rtl/ism_csr_regs.sv
rtl/ism_csr_settings.sv
rtl/ism_csr_sum.sv
rtl/ism_egress.sv
rtl/ism_egress_stream.sv
rtl/ism_egress_walk.sv
rtl/ism_ingress.sv
rtl/ism_light_sleep.sv
rtl/ism_link.sv
rtl/ism_link_bank.sv
rtl/ism_link_inject.sv
rtl/ism_link_scrub.sv
rtl/ism_power.sv
rtl/ism_queue.sv
rtl/ism_queue_copy_pool.sv
rtl/ism_queue_copy_store.sv
rtl/ism_queue_cut_through.sv
rtl/ism_queue_enqueue.sv
rtl/ism_queue_flush.sv
rtl/ism_queue_frame_state.sv
rtl/ism_queue_grant.sv
rtl/ism_queue_heads.sv
rtl/ism_queue_place.sv
rtl/ism_queue_release.sv
rtl/ism_queue_state_part.sv
rtl/ism_reclaim.sv
rtl/ism_reset_sync.sv
rtl/ism_secded_decode.sv
rtl/ism_secded_encode.sv
rtl/ism_sram_1r1w.sv
rtl/ism_sram_1rw.sv
rtl/ism_stats.sv
rtl/ism_stats_counter_ram.sv
rtl/ism_stats_deltas.sv
rtl/ism_sync.sv
rtl/ism_write_admit.sv
rtl/ism_write_alloc.sv
rtl/ism_write_context.sv
rtl/ism_write_hold.sv
rtl/ism_write_pick.sv
rtl/ism_write_pipe.sv
rtl/ism_top.sv
