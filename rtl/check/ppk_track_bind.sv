// Checker bindings for the tracker

bind ppk_track ppk_track_check u_track_check (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .track_result_match_valid(track_result_match_valid),
    .result_track_match_ready(result_track_match_ready),
    .track_result_match      (track_result_match),
    .match_push              (match_push),
    .match_pop               (match_pop),
    .match_count_q           (match_count_q),
    .track_lane_done_valid   (track_lane_done_valid),
    .lane_track_done_ready   (lane_track_done_ready),
    .job_active_q            (job_active_q),
    .cur_tag_q               (cur_tag_q),
    .cur_base_q              (cur_base_q),
    .cur_next_q              (cur_next_q),
    .advance                 (u_sched.advance),
    .advance_pos             (advance_pos),
    .mark_limit              (u_sched.mark_limit),
    .entries                 (entries),
    .track_pos_q             (track_pos),
    .group_d_q               (group_d),
    .slot_d_q                (slot_d),
    .entry_insert_hit        (entry_insert_hit),
    .entry_load              (entry_load),
    .insert                  (insert),
    .hist                    (hist),
    .want_insert             (u_stages.want_insert),
    .place_found             (u_stages.place_found),
    .place_hit_d             (u_stages.place_hit_d),
    .place_newest_d_q        (u_stages.place_newest_d_q),
    .place_body_d_q          (u_stages.place_body_d_q),
    .place_gone_d_q          (u_stages.place_gone_d_q),
    .group_end_d_q           (u_stages.group_end_d_q),
    .group_b_q               (group_b),
    .slot_b_q                (u_stages.slot_b_q),
    .look_hit_b              (u_stages.look_hit_b),
    .group_c_q               (group_c),
    .slot_c_q                (u_stages.slot_c_q),
    .out_class_c_q           (u_stages.out_class_c_q),
    .save_scan_q             (u_save.scan_q),
    .cap_pos_q               (u_stages.cap_pos_q),
    .pos_c_q                 (u_stages.pos_c_q),
    .forward_valid_q         (u_stages.forward_valid_q),
    .forward_end_q           (u_stages.forward_end_q),
    .ctx_valid               (lane_track_ctx_valid),
    .ctx_ready               (track_lane_ctx_ready),
    .ctx_beat                (lane_track_ctx),
    .load_current            (load_current),
    .load_drop               (load_drop),
    .entry_held              (entry_held),
    .next_entry_q            (next_entry_q),
    .load_held               (load_held),
    .want_alloc              (u_stages.want_alloc),
    .alloc_ok                (u_stages.alloc_ok),
    .before_held_q           (before_held_q)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_match_group_t))
) u_match_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(track_result_match_valid),
    .ready(result_track_match_ready),
    .data (track_result_match)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_track_done_t))
) u_done_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(track_lane_done_valid),
    .ready(lane_track_done_ready),
    .data (track_lane_done)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_ctx_beat_t))
) u_save_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(track_lane_save_valid),
    .ready(lane_track_save_ready),
    .data (track_lane_save)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_ctx_beat_t))
) u_ctx_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_ctx_valid),
    .ready(track_lane_ctx_ready),
    .data (lane_track_ctx)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_class_beat_t))
) u_class_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_class_valid),
    .ready(track_lane_class_ready),
    .data (lane_track_class)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_track_job_t))
) u_job_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_job_valid),
    .ready(track_lane_job_ready),
    .data (lane_track_job)
);

bind ppk_track ppk_handshake_check #(
    .WIDTH(ppk_pkg::EVENTS_PER_CYCLE * (1 + $bits(ppk_pkg::ppk_event_t)))
) u_event_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(|verify_track_event_valid),
    .ready(track_verify_event_ready),
    .data ({verify_track_event_valid, verify_track_event})
);
