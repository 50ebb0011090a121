// Checker bindings for the register block, interrupts, ring fetch and dispatcher

bind ppk_csr ppk_csr_check u_csr_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wready      (s_axil_wready),
    .s_axil_arready     (s_axil_arready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .csr_all_cring_clear(csr_all_cring_clear),
    .csr_rsm_slot_cmd   (csr_rsm_slot_cmd),
    .csr_ctx_cmd        (csr_ctx_cmd),
    .lane_csr_state     (lane_csr_state),
    .perf_q             (perf_q),
    .lane_perf_q        (lane_perf_q),
    .write_global       (write_global),
    .write_lane_perf    (write_lane_perf),
    .write_global_offset(write_global_offset),
    .aw_addr_q          (aw_addr_q)
);

bind ppk_irq ppk_irq_check u_irq_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .irq_csr_cring_pending(irq_csr_cring_pending),
    .csr_irq_cring_mask   (csr_irq_cring_mask),
    .csr_irq_err_active   (csr_irq_err_active),
    .irq                  (irq)
);

bind ppk_ring_fetch ppk_ring_fetch_check #(
    .CREDIT_W(CREDIT_W),
    .OPEN_W  (OPEN_W),
    .ADDR_W  (BUFFER_ADDR_W)
) u_ring_fetch_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ring_axi_rd_req_valid   (ring_axi_rd_req_valid),
    .axi_ring_rd_req_ready   (axi_ring_rd_req_ready),
    .ring_axi_rd_req         (ring_axi_rd_req),
    .ring_dispatch_desc_valid(ring_dispatch_desc_valid),
    .dispatch_ring_desc_ready(dispatch_ring_desc_ready),
    .ring_dispatch_desc      (ring_dispatch_desc),
    .ring_rsm_ref_inc        (ring_rsm_ref_inc),
    .csr_ring_jring_cfg      (csr_ring_jring_cfg),
    .sel_valid_q             (sel_valid_q),
    .sel_ring_q              (sel_ring_q),
    .sel_base_q              (sel_base_q),
    .credit_q                (credit_q),
    .drain_q                 (drain_q),
    .stopped_q               (stopped_q),
    .open_q                  (open_q),
    .burst_push              (burst_push),
    .burst_valid             (burst_valid),
    .axi_ring_rd_resp_valid  (axi_ring_rd_resp_valid),
    .write_addr              (write_addr),
    .write_even_q            (write_even_q),
    .write_odd_q             (write_odd_q),
    .write_addr_q            (write_addr_q),
    .burst_push_q            (burst_push_q),
    .read_issue              (read_issue),
    .read_addr               (read_addr)
);

bind ppk_dispatch ppk_dispatch_check u_dispatch_check (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ring_dispatch_desc_valid     (ring_dispatch_desc_valid),
    .dispatch_ring_desc_ready     (dispatch_ring_desc_ready),
    .ring_dispatch_desc           (ring_dispatch_desc),
    .dispatch_lane_job_valid      (dispatch_lane_job_valid),
    .lane_dispatch_job_ready      (lane_dispatch_job_ready),
    .dispatch_all_job             (dispatch_all_job),
    .dispatch_dma_job_valid       (dispatch_dma_job_valid),
    .dma_dispatch_job_ready       (dma_dispatch_job_ready),
    .dispatch_ctx_load_valid      (dispatch_ctx_load_valid),
    .ctx_dispatch_load_ready      (ctx_dispatch_load_ready),
    .dispatch_result_job_valid    (dispatch_result_job_valid),
    .result_dispatch_job_ready    (result_dispatch_job_ready),
    .result_dispatch_release_valid(result_dispatch_release_valid),
    .result_dispatch_release_tag  (result_dispatch_release_tag),
    .dispatch_ring_window_pop     (dispatch_ring_window_pop),
    .insert                       (insert),
    .insert_ring                  (insert_ring),
    .window_full                  (window_full),
    .pick                         (pick),
    .grant                        (grant),
    .cring_outstanding            (cring_outstanding),
    .cring_mask                   (cring_mask),
    .reserve_pending_q            (reserve_pending_q),
    .tag_busy_q                   (tag_busy_q),
    .tag_flow_q                   (tag_flow_q)
);

bind ppk_dispatch_window ppk_dispatch_window_check u_window_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .insert_valid     (insert_valid),
    .window_full      (window_full),
    .pick_valid       (pick_valid),
    .candidate_index_q(candidate_index_q),
    .valid_q          (valid_q),
    .busy_q           (busy_q),
    .flow_q           (flow_q),
    .older_q          (older_q)
);
