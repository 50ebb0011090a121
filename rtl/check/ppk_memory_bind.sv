// Checker bindings for the memory units

bind ppk_axi_mgr ppk_axi_mgr_check u_axi_mgr_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .arvalid  (m_axi_arvalid),
    .arready  (m_axi_arready),
    .arid     (m_axi_arid),
    .araddr   (m_axi_araddr),
    .arlen    (m_axi_arlen),
    .awvalid  (m_axi_awvalid),
    .awready  (m_axi_awready),
    .awid     (m_axi_awid),
    .awaddr   (m_axi_awaddr),
    .awlen    (m_axi_awlen),
    .wvalid   (m_axi_wvalid),
    .wready   (m_axi_wready),
    .wlast    (m_axi_wlast),
    .rready   (m_axi_rready),
    .bready   (m_axi_bready),
    .chan_beat(axi_csr_chan_beat)
);

bind ppk_dma ppk_dma_check #(
    .OUTSTANDING_W(OUTSTANDING_W),
    .RESERVE_W    (RESERVE_W)
) u_dma_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .outstanding  (outstanding_q),
    .reserve      (reserve),
    .rd_req_valid (dma_axi_rd_req_valid),
    .rd_req_ready (axi_dma_rd_req_ready),
    .rd_req       (dma_axi_rd_req),
    .payload_valid(dma_lane_payload_valid),
    .payload_ready(lane_dma_payload_ready),
    .payload      (dma_lane_payload),
    .walk_active  (walk_active),
    .walk_end_here(walk_end_here),
    .walk_split   (walk_split)
);

bind ppk_ctx_mgr ppk_ctx_check #(
    .ENTRIES(ENTRIES)
) u_ctx_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .present        (u_table.present_q),
    .flow           (u_table.flow_q),
    .pinned         (u_table.pinned_q),
    .dirty          (u_table.dirty_q),
    .wb_busy        (u_table.wb_busy_q),
    .wb_failed      (u_table.wb_failed_q),
    .refuse_fire    (u_lookup.refuse_fire),
    .alloc_fire     (alloc_fire),
    .alloc_entry    (alloc_entry),
    .fill_bank_valid(port_valid[FILL_PORT]),
    .fill_bank_grant(port_grant[FILL_PORT]),
    .fill_bank_entry(port_addr[FILL_PORT][BANK_ADDR_W-1-:ENTRY_W]),
    .filling        (u_table.filling_q),
    .save_write     (port_valid[SAVE_PORT+LANES-1:SAVE_PORT] & port_grant[SAVE_PORT+LANES-1:SAVE_PORT]),
    .save_entry     (save_entry),
    .save_mute      (save_mute),
    .save_mute_entry(save_req_entry),
    .commit_apply   (commit_apply),
    .commit_fire    (commit_fire),
    .mark_fire      (mark_fire),
    .release_valid  (release_valid),
    .release_wait   (u_table.release_wait_q),
    .commit_entry   (commit_entry),
    .commit_kind    (commit_kind_sel),
    .fill_slot_muted(fill_slot_muted),
    .fill_slot_entry(fill_slot_entry),
    .fill_resp_valid(axi_ctx_rd_resp_valid),
    .fill_resp_tag  (axi_ctx_rd_resp.tag),
    .fill_slot_busy (fill_slot_busy),
    .load_valid     (ctx_lane_load_valid),
    .load_ready     (lane_ctx_load_ready),
    .load           (ctx_lane_load),
    .rd_req_valid   (ctx_axi_rd_req_valid),
    .rd_req_ready   (axi_ctx_rd_req_ready),
    .rd_req         (ctx_axi_rd_req),
    .wr_req_valid   (ctx_axi_wr_req_valid),
    .wr_req_ready   (axi_ctx_wr_req_ready),
    .wr_req         (ctx_axi_wr_req),
    .wr_data_valid  (ctx_axi_wr_data_valid),
    .wr_data_ready  (axi_ctx_wr_data_ready),
    .wr_data        (ctx_axi_wr_data)
);
