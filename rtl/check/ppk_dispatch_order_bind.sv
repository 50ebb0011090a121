// Dispatcher ordering checker binding

bind ppk_dispatch ppk_dispatch_order_check u_dispatch_order_check (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .csr_ring_jring_cfg           (csr_ring_jring_cfg),
    .csr_all_cring_cfg            (csr_all_cring_cfg),
    .csr_all_cring_clear          (csr_all_cring_clear),
    .ring_dispatch_desc_valid     (ring_dispatch_desc_valid),
    .dispatch_ring_desc_ready     (dispatch_ring_desc_ready),
    .ring_dispatch_desc           (ring_dispatch_desc),
    .dispatch_ring_window_pop     (dispatch_ring_window_pop),
    .lane_dispatch_job_ready      (lane_dispatch_job_ready),
    .dispatch_all_job             (dispatch_all_job),
    .dma_dispatch_job_ready       (dma_dispatch_job_ready),
    .ctx_dispatch_load_ready      (ctx_dispatch_load_ready),
    .dispatch_result_job_valid    (dispatch_result_job_valid),
    .result_dispatch_job_ready    (result_dispatch_job_ready),
    .result_dispatch_release_valid(result_dispatch_release_valid),
    .result_dispatch_release_tag  (result_dispatch_release_tag),
    .dispatch_csr_idle            (dispatch_csr_idle),
    .tag_busy_q                   (tag_busy_q),
    .tag_flow_q                   (tag_flow_q)
);
