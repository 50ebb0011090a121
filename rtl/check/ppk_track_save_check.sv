// Tracker save checker

module ppk_track_save_check
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 request_take,
    input logic             [        TAG_W-1:0] lane_track_save_tag,
    input ppk_track_entry_t [TRACK_ENTRIES-1:0] entries,
    input logic  [CLASSES-1:0][   CAP_AGES-1:0] saved_rows,
    input logic             [       POSM_W-1:0] saved_pos,
    input logic                                 track_lane_save_valid,
    input logic                                 lane_track_save_ready,
    input ppk_ctx_beat_t                        track_lane_save,
    input logic             [              7:0] track_lane_save_count,
    input logic                                 track_lane_save_decided,
    input logic                                 track_lane_save_dropped
);

  logic                                 counting_q;
  logic             [TRACK_ENTRIES-1:0] owned_q;
  logic             [  ENTRY_CNT_W-1:0] live_total;
  logic             [  ENTRY_CNT_W-1:0] live_total_q;
  logic             [              7:0] sent_q;
  logic                                 beat_take;
  logic                                 beat_entry;
  logic                                 beat_live;
  logic             [              7:0] sent_total;
  logic             [              7:0] expect_count;
  logic                                 expect_dropped;

  // Judge an entry by the save rule: a run that still counts at an end at the next expected
  // offset, or for a bitmap a newest end within the horizon
  function automatic logic entry_live(input ppk_track_key_t key, input logic [POSM_W-1:0] newest,
                                      input logic [BODY_W-1:0] body,
                                      input logic [CLASSES-1:0][CAP_AGES-1:0] rows,
                                      input logic [POSM_W-1:0] last_pos);
    if (key.form == FORM_BITMAP) begin
      return POSM_W'(last_pos - newest) < POSM_W'(key.horizon);
    end
    return !(&spans_gone(lazy_caps(body, key.class_en, rows[key.class_id], last_pos, newest),
                         last_pos + POSM_W'(1), key));
  endfunction

  // Mark the saved job's entries at the request
  always_ff @(posedge clk) begin
    if (request_take) begin
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        owned_q[index] <= entries[index].valid && (entries[index].tag == lane_track_save_tag);
      end
    end
  end

  // Count the live ones once the kept history is selected, a cycle after the request
  always_comb begin
    ppk_track_entry_t held;
    live_total = '0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      if (owned_q[index] &&
          entry_live(held.key, held.newest, held.body, saved_rows, saved_pos)) begin
        live_total = live_total + ENTRY_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
    end else begin
      counting_q <= request_take;
    end
  end

  always_ff @(posedge clk) begin
    if (counting_q) begin
      live_total_q <= live_total;
    end
  end

  // Follow the entry beats the lane takes
  assign beat_take = track_lane_save_valid && lane_track_save_ready;
  assign beat_entry = track_lane_save.index >= CTX_BEAT_W'(CTX_ENTRY_BEAT);

  always_comb begin
    ppk_track_saved_t saved;
    saved = track_lane_save.data[$bits(ppk_track_saved_t)-1:0];
    beat_live = entry_live(saved.key, saved.newest, saved.body, saved_rows, saved_pos);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (request_take) begin
      sent_q <= '0;
    end else if (beat_take && beat_entry) begin
      sent_q <= sent_q + 8'd1;
    end
  end

  assign sent_total = sent_q + 8'(beat_entry);
  assign expect_count = (live_total_q > ENTRY_CNT_W'(SAVE_ENTRIES)) ? 8'(SAVE_ENTRIES) :
      8'(live_total_q);
  assign expect_dropped = (live_total_q > ENTRY_CNT_W'(SAVE_ENTRIES));

  // Every entry sent is live, and in beat order
  assert property (@(posedge clk) disable iff (!rst_n) (beat_take && beat_entry) |-> beat_live)
  else $error("save sent an entry that the next job cannot use");

  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_take && beat_entry) |->
        (track_lane_save.index == CTX_BEAT_W'(CTX_ENTRY_BEAT) + CTX_BEAT_W'(sent_q)))
  else $error("save entry beat out of order");

  // No more entries than the save limit, so every beat index lies within the context
  assert property (@(posedge clk) disable iff (!rst_n)
    (track_lane_save_count <= 8'(SAVE_ENTRIES)) &&
        (!(beat_take && beat_entry) || (sent_q < 8'(SAVE_ENTRIES))))
  else $error("save past its entry limit");

  // The count is the entry beats sent, and entries are dropped only past the save limit
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_take && track_lane_save.last) |-> (track_lane_save_count == sent_total))
  else $error("save count differs from the entry beats sent");

  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_take && track_lane_save.last && track_lane_save_dropped) |->
        (sent_total == 8'(SAVE_ENTRIES)))
  else $error("save dropped an entry below its limit");

  // The dropped flag is known from the end of the scan, before the last beat
  assert property (@(posedge clk) disable iff (!rst_n)
    track_lane_save_decided |-> (track_lane_save_dropped == expect_dropped))
  else $error("save decided a dropped flag that differs from the job's live entries");

  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_take && track_lane_save.last) |-> track_lane_save_decided)
  else $error("save ended before deciding its dropped flag");

  // Every live entry is sent up to the limit
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_take && track_lane_save.last) |->
        ((track_lane_save_count == expect_count) && (track_lane_save_dropped == expect_dropped)))
  else $error("save count differs from the job's live entries");

endmodule
