rtl/core/ppk_pkg.sv
rtl/core/ppk_track_pkg.sv
rtl/prim/ppk_macro_pkg.sv
rtl/prim/ppk_fifo.sv
rtl/prim/ppk_ram_1r1w.sv
rtl/prim/ppk_ram_sp.sv
rtl/prim/ppk_reset_sync.sv
rtl/prim/ppk_rr_arb.sv
rtl/prim/ppk_skid.sv
rtl/prim/ppk_wrr_arb.sv
rtl/core/ppk_approx.sv
rtl/core/ppk_axi_mgr.sv
rtl/core/ppk_csr.sv
rtl/core/ppk_ctx_banks.sv
rtl/core/ppk_ctx_cmd.sv
rtl/core/ppk_ctx_commit.sv
rtl/core/ppk_ctx_fill.sv
rtl/core/ppk_ctx_load.sv
rtl/core/ppk_ctx_lookup.sv
rtl/core/ppk_ctx_mgr.sv
rtl/core/ppk_ctx_pick.sv
rtl/core/ppk_ctx_save.sv
rtl/core/ppk_ctx_table.sv
rtl/core/ppk_ctx_wb.sv
rtl/core/ppk_decode.sv
rtl/core/ppk_desc_check.sv
rtl/core/ppk_dispatch.sv
rtl/core/ppk_dispatch_window.sv
rtl/core/ppk_dma.sv
rtl/core/ppk_fanout.sv
rtl/core/ppk_history.sv
rtl/core/ppk_irq.sv
rtl/core/ppk_lane.sv
rtl/core/ppk_lane_cand.sv
rtl/core/ppk_lane_ctrl.sv
rtl/core/ppk_lane_ctx.sv
rtl/core/ppk_lane_input.sv
rtl/core/ppk_lane_save.sv
rtl/core/ppk_lane_scan.sv
rtl/core/ppk_lit_store.sv
rtl/core/ppk_prefilter.sv
rtl/core/ppk_result.sv
rtl/core/ppk_result_lane.sv
rtl/core/ppk_ring_fetch.sv
rtl/core/ppk_rsm.sv
rtl/core/ppk_rsm_fill.sv
rtl/core/ppk_rsm_load.sv
rtl/core/ppk_rsm_slots.sv
rtl/core/ppk_store_xbar.sv
rtl/core/ppk_top.sv
rtl/core/ppk_track.sv
rtl/core/ppk_track_alloc.sv
rtl/core/ppk_track_class.sv
rtl/core/ppk_track_table.sv
rtl/core/ppk_track_update.sv
rtl/core/ppk_track_interval.sv
rtl/core/ppk_track_link.sv
rtl/core/ppk_track_save.sv
rtl/core/ppk_track_sched.sv
rtl/core/ppk_track_stages.sv
rtl/core/ppk_verify.sv
rtl/core/ppk_verify_gather.sv
rtl/core/ppk_verify_hash.sv
rtl/core/ppk_verify_lane.sv
rtl/core/ppk_verify_pair.sv
rtl/core/ppk_verify_read.sv
rtl/core/ppk_verify_walk.sv
