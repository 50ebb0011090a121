// Tracker save checker binding

bind ppk_track_save ppk_track_save_check u_save_rule_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .request_take           (request_take),
    .lane_track_save_tag    (lane_track_save_tag),
    .entries                (entries),
    .saved_rows             (saved_rows),
    .saved_pos              (saved_pos),
    .track_lane_save_valid  (track_lane_save_valid),
    .lane_track_save_ready  (lane_track_save_ready),
    .track_lane_save        (track_lane_save),
    .track_lane_save_count  (track_lane_save_count),
    .track_lane_save_decided(track_lane_save_decided),
    .track_lane_save_dropped(track_lane_save_dropped)
);
