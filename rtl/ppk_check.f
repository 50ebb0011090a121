rtl/check/ppk_approx_check.sv
rtl/check/ppk_axi_mgr_check.sv
rtl/check/ppk_cover.sv
rtl/check/ppk_csr_check.sv
rtl/check/ppk_ctx_check.sv
rtl/check/ppk_dispatch_check.sv
rtl/check/ppk_dispatch_order_check.sv
rtl/check/ppk_dispatch_window_check.sv
rtl/check/ppk_dma_check.sv
rtl/check/ppk_fifo_check.sv
rtl/check/ppk_handshake_check.sv
rtl/check/ppk_irq_check.sv
rtl/check/ppk_lane_check.sv
rtl/check/ppk_lane_ctrl_check.sv
rtl/check/ppk_lane_save_check.sv
rtl/check/ppk_lane_input_check.sv
rtl/check/ppk_result_check.sv
rtl/check/ppk_result_lane_check.sv
rtl/check/ppk_ring_fetch_check.sv
rtl/check/ppk_rsm_check.sv
rtl/check/ppk_rsm_slots_check.sv
rtl/check/ppk_store_check.sv
rtl/check/ppk_track_check.sv
rtl/check/ppk_track_save_check.sv
rtl/check/ppk_verify_check.sv
rtl/check/ppk_verify_read_check.sv
rtl/check/ppk_cover_bind.sv
rtl/check/ppk_dispatch_order_bind.sv
rtl/check/ppk_front_bind.sv
rtl/check/ppk_lane_bind.sv
rtl/check/ppk_memory_bind.sv
rtl/check/ppk_prim_bind.sv
rtl/check/ppk_slot_result_bind.sv
rtl/check/ppk_track_bind.sv
rtl/check/ppk_track_save_bind.sv
rtl/check/ppk_verify_bind.sv
