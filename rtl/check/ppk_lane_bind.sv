// Checker bindings for the lane

bind ppk_lane ppk_lane_check u_lane_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_valid  (dispatch_lane_job_valid),
    .job_ready  (lane_dispatch_job_ready),
    .job_tag    (dispatch_all_job.tag),
    .cand_valid (lane_verify_cand_valid),
    .cand_ready (verify_lane_cand_ready),
    .cand       (lane_verify_cand),
    .watermark  (lane_verify_watermark),
    .class_valid(lane_track_class_valid),
    .class_ready(track_lane_class_ready),
    .class_beat (lane_track_class)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_cand_t))
) u_cand_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_verify_cand_valid),
    .ready(verify_lane_cand_ready),
    .data (lane_verify_cand)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_class_beat_t))
) u_class_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_class_valid),
    .ready(track_lane_class_ready),
    .data (lane_track_class)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_track_job_t))
) u_track_job_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_job_valid),
    .ready(track_lane_job_ready),
    .data (lane_track_job)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_ctx_beat_t))
) u_track_ctx_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_ctx_valid),
    .ready(track_lane_ctx_ready),
    .data (lane_track_ctx)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH(ppk_pkg::TAG_W)
) u_track_save_req_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_track_save_req_valid),
    .ready(track_lane_save_req_ready),
    .data (lane_track_save_tag)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_save_req_t))
) u_save_req_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_ctx_save_req_valid),
    .ready(ctx_lane_save_req_ready),
    .data (lane_ctx_save_req)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_ctx_beat_t))
) u_save_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_ctx_save_valid),
    .ready(ctx_lane_save_ready),
    .data (lane_ctx_save)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_fill_req_t))
) u_fill_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_rsm_fill_req_valid),
    .ready(rsm_lane_fill_req_ready),
    .data (lane_rsm_fill_req)
);

bind ppk_lane ppk_handshake_check #(
    .WIDTH($bits(ppk_pkg::ppk_lane_done_t))
) u_result_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lane_result_done_valid),
    .ready(result_lane_done_ready),
    .data (lane_result_done)
);

bind ppk_lane_input ppk_lane_input_check #(
    .DEPTH  (ppk_pkg::INPUT_BUFFER_BEATS),
    .COUNT_W($clog2(ppk_pkg::INPUT_BUFFER_BEATS + 1))
) u_input_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .issue     (issue),
    .buffered  (buffered_q),
    .beat_valid(beat_valid),
    .beat_count(beat_count),
    .beat_last (beat_last)
);

bind ppk_lane_save ppk_lane_save_check u_save_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_valid  (start_valid),
    .start_ready  (start_ready),
    .job_kind     (job_kind),
    .job_fits     (job_fits),
    .job_tag      (job_tag),
    .saving_tag   (job_q.tag),
    .busy         (busy),
    .ahead        (ahead),
    .ahead_valid  (ahead_valid_q),
    .track_decided(track_decided),
    .track_dropped(track_dropped),
    .result_valid (result_valid),
    .result_ready (result_ready),
    .result       (result)
);

bind ppk_lane_ctrl ppk_lane_ctrl_check u_ctrl_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .count           (count_q),
    .verify_entry    (verify_ptr_q),
    .entry_valid     (valid_q),
    .entry_tag       (entry_tag),
    .track_done_valid(track_done_valid),
    .track_done      (track_done),
    .save_finished   (retire),
    .perf_scan       (perf_scan),
    .perf_replay     (perf_replay),
    .perf_running    (perf_running),
    .perf_held       (perf_held),
    .perf_hold_verifier(perf_hold_verifier),
    .perf_hold_history(perf_hold_history),
    .perf_hold_tracker(perf_hold_tracker),
    .perf_mark_wait  (perf_mark_wait),
    .perf_event_wait (perf_event_wait),
    .state           (state)
);
