// Checker bindings for the verifier and approximate matcher

bind ppk_verify_lane ppk_verify_check #(
    .FLIGHT_COUNT_W(FLIGHT_COUNT_W)
) u_verify_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .cand_valid     (lane_verify_cand_valid),
    .cand_ready     (verify_lane_cand_ready),
    .cand           (lane_verify_cand),
    .lane_watermark (lane_verify_watermark),
    .event_valid    (verify_track_event_valid),
    .event_ready    (track_verify_event_ready),
    .events         (verify_track_event),
    .watermark      (verify_track_watermark),
    .compare_done   (compare_done),
    .confirmed      (confirmed),
    .confirm_new    (confirm_new_q),
    .confirm_pending(confirm_pending_q),
    .confirm        (verify_csr_confirm),
    .index_push     (s4_valid_q && index_in_ready),
    .index_req_valid(s4_req_valid_q),
    .index_req_bank (s4_req_bank_q),
    .walk_push      (gather_valid && gather_ready),
    .walk_item      (walk_item),
    .fetch_push     (fetch_valid && fetch_ready),
    .fetch_item     (fetch_item),
    .fetch_req_valid(fetch_req_valid),
    .fetch_req_bank (fetch_req_bank),
    .pair_push      (pair_valid && compare_load),
    .pair_present   (pair_present),
    .pair_pick      (pair_pick),
    .fanout_push    (compare_valid_q && (forward != '0) && fanout_in_ready),
    .fanout_present (forward),
    .fanout_has_records(has_records),
    .fanout_rule_base(fanout_rule_base),
    .fanout_rec     (fanout_rec),
    .fanout_cnt     (fanout_cnt),
    .window_free    (window_free_q),
    .window_alloc   (window_alloc),
    .window_taken   (window_next_onehot),
    .window_release (window_release),
    .compare_release(compare_done ? release_window : 2'b00),
    .compare_window ({compare_pick_q[1].head.window, compare_pick_q[0].head.window}),
    .walk_release   (walk_release),
    .walk_window    (walk_item.head.window),
    .walk_drop      (walk_drop),
    .flight_count   (flight_count_q),
    .beyond_count   (beyond_count_q)
);

bind ppk_store_xbar ppk_store_check #(
    .LANES     (LANES),
    .LANE_PORTS(LANE_PORTS),
    .BANKS     (BANKS),
    .ADDR_W    (ADDR_W)
) u_store_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_req_valid  (port_req_valid),
    .port_req_addr   (port_req_addr),
    .port_req_bank   (port_req_bank),
    .port_req_grant  (port_req_grant),
    .port_req_present(port_req_present),
    .write_valid     (write_valid),
    .write_ready     (write_ready),
    .bank_lane_grant (bank_lane_grant),
    .bank_lane_winner(bank_lane_winner),
    .bank_write      (bank_write)
);

bind ppk_approx ppk_approx_check u_approx_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .cand_valid    (approx_cand_valid),
    .cand_ready    (approx_cand_ready),
    .cand          (approx_cand),
    .watermark     (approx_watermark),
    .early_watermark(approx_early_watermark),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_tag        (in_tag),
    .in_restart    (in_restart),
    .queue_in_valid(queue_in_valid),
    .queue_in_ready(queue_in_ready),
    .table_wr_valid(table_wr_valid),
    .table_wr      (table_wr),
    .bank_busy     (bank_busy),
    .replay_valid  (replay_valid),
    .replay_ready  (replay_ready),
    .replay_beat   (replay_beat),
    .replay_live   (replay_live),
    .spare_full    (spare_full_q),
    .spare_tag     (spare_tag_q)
);

bind ppk_verify_read ppk_handshake_check #(
    .WIDTH(META_W)
) u_out_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_meta)
);

bind ppk_verify_read ppk_verify_read_check #(
    .ENTRIES(ENTRIES),
    .PORTS  (PORTS),
    .REQS   (REQS),
    .META_W (META_W)
) u_read_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .push        (push),
    .pop         (pop),
    .head        (head_q),
    .tail        (tail_q),
    .count       (count_q),
    .in_meta     (in_meta),
    .in_req_valid(in_req_valid),
    .in_req_bank (in_req_bank),
    .out_meta    (out_meta),
    .port_busy   (port_busy),
    .port_full   (port_full),
    .port_bank   (port_bank_q),
    .read_ptr    (read_ptr_q),
    .write_ptr   (write_ptr_q),
    .port_grant  (port_req_grant),
    .return_valid(tag_second_valid_q),
    .return_entry(return_entry),
    .return_req  (return_req)
);
