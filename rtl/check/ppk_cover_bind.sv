// Cover point binding

bind ppk_top ppk_cover u_cover (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .m_axi_awvalid           (m_axi_awvalid),
    .m_axi_awready           (m_axi_awready),
    .m_axi_awaddr            (m_axi_awaddr),
    .m_axi_wvalid            (m_axi_wvalid),
    .m_axi_wready            (m_axi_wready),
    .m_axi_wdata             (m_axi_wdata),
    .m_axi_wstrb             (m_axi_wstrb),
    .m_axi_wlast             (m_axi_wlast),
    .ring_dispatch_desc_valid(ring_dispatch_desc_valid),
    .dispatch_ring_desc_ready(dispatch_ring_desc_ready),
    .ring_dispatch_desc      (ring_dispatch_desc),
    .verify_track_event_valid(verify_track_event_valid),
    .track_verify_event_ready(track_verify_event_ready),
    .verify_track_event      (verify_track_event),
    .ring_csr_jring_status   (ring_csr_jring_status),
    .result_csr_cring_status (result_csr_cring_status),
    .csr_all_cring_cfg       (csr_all_cring_cfg),
    .ctx_csr_hit             (ctx_csr_hit),
    .ctx_csr_miss            (ctx_csr_miss),
    .client_axi_wr_req_valid (client_axi_wr_req_valid),
    .axi_client_wr_req_ready (axi_client_wr_req_ready),
    .csr_rsm_slot_cmd        (csr_rsm_slot_cmd),
    .dma_lane_payload_valid  (dma_lane_payload_valid)
);
