// Checker bindings for the ruleset manager and the result writer

bind ppk_rsm_slots ppk_rsm_slots_check #(
    .SLOT_COUNT(SLOT_COUNT),
    .COUNT_W   (COUNT_W)
) u_slots_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_state(slot_state),
    .slot_count(slot_count),
    .ring_check(ring_inc),
    .ring_inc  (ring_inc_q),
    .ctx_inc   (ctx_inc),
    .ctx_dec   (ctx_dec),
    .result_dec(result_dec)
);

bind ppk_rsm ppk_rsm_check u_rsm_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .load_accept            (load_accept),
    .cmd_in_ready           (cmd_in_ready),
    .load_busy              (load_busy),
    .axi_rsm_rd_resp_valid  (axi_rsm_rd_resp_valid),
    .load_table_wr_valid    (load_table_wr_valid),
    .fill_table_rd_valid    (fill_table_rd_valid),
    .rsm_lane_table_wr_valid(rsm_lane_table_wr_valid),
    .rsm_lane_fill_req_ready(rsm_lane_fill_req_ready),
    .rsm_all_slot_status    (rsm_all_slot_status),
    .rsm_verify_layout      (rsm_verify_layout)
);

bind ppk_rsm ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_rd_req_t))
) u_rd_req_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsm_axi_rd_req_valid),
    .ready(axi_rsm_rd_req_ready),
    .data (rsm_axi_rd_req)
);

bind ppk_rsm ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_store_wr_t))
) u_store_wr_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rsm_verify_store_wr_valid),
    .ready(verify_rsm_store_wr_ready),
    .data (rsm_verify_store_wr)
);

bind ppk_result ppk_result_check u_result_check (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .dispatch_result_job_valid    (dispatch_result_job_valid),
    .result_dispatch_job_ready    (result_dispatch_job_ready),
    .dispatch_all_job             (dispatch_all_job),
    .result_dispatch_release_valid(result_dispatch_release_valid),
    .result_dispatch_release_tag  (result_dispatch_release_tag),
    .result_rsm_ref_dec           (result_rsm_ref_dec),
    .result_axi_wr_req_valid      (result_axi_wr_req_valid),
    .axi_result_wr_req_ready      (axi_result_wr_req_ready),
    .result_axi_wr_req            (result_axi_wr_req),
    .result_axi_wr_data_valid     (result_axi_wr_data_valid),
    .axi_result_wr_data_ready     (axi_result_wr_data_ready),
    .result_axi_wr_data           (result_axi_wr_data),
    .axi_result_wr_resp_valid     (axi_result_wr_resp_valid),
    .axi_result_wr_resp           (axi_result_wr_resp),
    .result_csr_cpl_error         (result_csr_cpl_error),
    .result_csr_result_error      (result_csr_result_error),
    .result_csr_error_addr        (result_csr_error_addr),
    .malformed_in_ready           (malformed_in_ready),
    .result_csr_idle              (result_csr_idle),
    .lane_result_saved_valid      (lane_result_saved_valid),
    .lane_result_saved_tag        (lane_result_saved_tag),
    .saved_q                      (saved_q),
    .release_pending              (release_pending),
    .build_valid_q                (build_valid_q),
    .build_cpl                    (build_entry_q.cpl),
    .build_move                   (build_move),
    .req_free                     (req_free),
    .data_job_in_ready            (data_job_in_ready),
    .entry_valid_q                (entry_valid_q),
    .entry_hit                    (entry_hit),
    .resp_result                  (resp_result)
);

bind ppk_result ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_wr_req_t))
) u_wr_req_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(result_axi_wr_req_valid),
    .ready(axi_result_wr_req_ready),
    .data (result_axi_wr_req)
);

bind ppk_result ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_wr_data_t))
) u_wr_data_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(result_axi_wr_data_valid),
    .ready(axi_result_wr_data_ready),
    .data (result_axi_wr_data)
);

bind ppk_result_lane ppk_result_lane_check #(
    .BUFFER_BEATS(BUFFER_BEATS),
    .PTR_W       (PTR_W)
) u_lane_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .record_step             (record_step),
    .match_q                 (match_q),
    .active_q                (active_q),
    .tag_q                   (tag_q),
    .written_q               (written_q),
    .limit_q                 (table_pack_limit[tag_q]),
    .closed_beats            (closed_beats),
    .track_result_match_valid(track_result_match_valid),
    .track_result_match      (track_result_match),
    .record_index            (record_index),
    .write_count             (write_count),
    .keep                    (keep),
    .done_valid_q            (done_valid_q),
    .done_q                  (done_q),
    .done_post               (done_post)
);

bind ppk_result_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_match_group_t))
) u_match_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(track_result_match_valid),
    .ready(result_track_match_ready),
    .data (track_result_match)
);

bind ppk_result_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_lane_done_t))
) u_done_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_result_done_valid),
    .ready(result_lane_done_ready),
    .data (lane_result_done)
);
