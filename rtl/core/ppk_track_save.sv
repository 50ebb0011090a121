// Tracker entry save and restore

// Entry beat, one live entry per 256-bit context beat from index 7
//
// | Bits      | Field                                                    |
// |-----------|----------------------------------------------------------|
// | [175:0]   | body: four runs of 44 bits, or the bitmap in [71:0]      |
// | [189:176] | newest end, stream offset modulo 2^14                    |
// | [201:190] | rule                                                     |
// | [205:202] | component index                                          |
// | [207:206] | form of the link out                                     |
// | [220:208] | horizon of the link out                                  |
// | [224:221] | class of the link out                                    |
// | [225]     | class enable of the link out                             |
// | [237:226] | merge width of the link out (gap maximum less minimum)   |
// | [249:238] | gap minimum of the link out                              |
// | [255:250] | zero                                                     |
//
// A run holds, from bit 0: first end (14), last end (14), first failing byte
// of the link class after the last end (14), cap valid, run valid. Offsets
// are stream offsets modulo 2^14. Bitmap bit d is an end at d positions
// before the job's last position. The tracker only reads back what it wrote,
// and a restored entry is valid only when the job starts at the saved next
// expected offset. The table keeps open runs uncapped and a bitmap from its
// newest end, so both are brought to this form on the way out and a bitmap
// is moved back on the way in.
//
// A counter or intervals entry is saved when a component of the flow's next
// job can still use it, and a bitmap while its newest end lies less than a
// horizon before the job's last position. The scan passes as candidates the
// entries within the horizon whose link class has no failing byte after the
// newest end 63 or more positions back and one of whose runs, capped, still
// counts at an end at the next expected offset. Every candidate is sent, but
// the newest beat waits in a hold register until the next candidate or the end
// of the candidates shows whether it is the last.

module ppk_track_save
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 lane_track_ctx_valid,
    output logic                                 track_lane_ctx_ready,
    // The lane's last flag is not needed to load
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_ctx_beat_t                        lane_track_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 lane_track_save_req_valid,
    output logic                                 track_lane_save_req_ready,
    input  logic             [        TAG_W-1:0] lane_track_save_tag,
    output logic                                 track_lane_save_valid,
    input  logic                                 lane_track_save_ready,
    output ppk_ctx_beat_t                        track_lane_save,
    output logic             [              7:0] track_lane_save_count,
    output logic                                 track_lane_save_decided,
    output logic                                 track_lane_save_dropped,
    input  logic                                 save_allowed,
    input  ppk_track_entry_t [TRACK_ENTRIES-1:0] entries,
    input  logic                                 load_hold,
    input  logic                                 load_cand_valid,
    output logic                                 load_valid,
    output ppk_track_entry_t                     load_entry,
    output logic                                 load_drop,
    output logic             [        TAG_W-1:0] load_tag,
    output logic                                 restore_valid,
    output logic             [              1:0] restore_beat,
    output logic             [              1:0] save_beat,
    input  logic             [       WORD_W-1:0] save_data,
    input  logic             [1:0][   TAG_W-1:0] saved_tag,
    input  logic                                 saved_newest_set,
    input  logic  [CLASSES-1:0][   CAP_AGES-1:0] saved_rows,
    input  logic             [       POSM_W-1:0] saved_pos,
    output logic                                 save_set,
    output logic             [TRACK_ENTRIES-1:0] release_mask,
    output logic                                 save_busy
);

  localparam int unsigned HIST_BEATS = CTX_ENTRY_BEAT - CTX_FAIL_BEAT;
  localparam int unsigned KEY_LO = BODY_W + POSM_W;
  localparam int unsigned SCAN_STEPS = 4;
  localparam int unsigned SCAN_WIDTH = (TRACK_ENTRIES + SCAN_STEPS - 1) / SCAN_STEPS;
  localparam int unsigned OLD_AGES = CAP_AGES - REACH;
  localparam int unsigned OLD_W = $clog2(OLD_AGES);

  typedef enum logic [1:0] {
    SAVE_IDLE  = 2'd0,
    SAVE_HIST  = 2'd1,
    SAVE_ENTRY = 2'd2,
    SAVE_DRAIN = 2'd3
  } ppk_track_save_e;

  ppk_track_save_e                      state_q;
  ppk_track_save_e                      state_d;
  logic                                 ready_q;
  logic             [        TAG_W-1:0] tag_q;
  logic             [TRACK_ENTRIES-1:0] owned_q;
  logic             [TRACK_ENTRIES-1:0] pending_q;
  logic             [TRACK_ENTRIES-1:0] pending_d;
  logic             [TRACK_ENTRIES-1:0] owned;
  logic             [   SCAN_STEPS:0]   scan_q;
  logic                                 scan_done;
  logic             [TRACK_ENTRIES-1:0] live_q;
  logic             [   SCAN_WIDTH-1:0] slice_live;
  logic             [TRACK_ENTRIES-1:0] scanned;
  logic             [TRACK_ENTRIES-1:0] cand;
  logic                                 cand_any;
  logic             [      CLASSES-1:0] old_found;
  logic             [CLASSES-1:0][OLD_W-1:0] old_first;
  logic             [       POSM_W-1:0] end_pos;
  logic             [  ENTRY_CNT_W-1:0] live_count;
  logic                                 running;
  logic                                 hist_send;
  logic                                 hist_hold;
  ppk_ctx_beat_t                        hist_beat;
  logic             [              7:0] count_q;
  logic                                 count_full;
  logic             [              1:0] hist_beat_q;
  logic                                 out_valid_q;
  ppk_ctx_beat_t                        out_q;
  ppk_ctx_beat_t                        out_d;
  logic                                 out_load;
  ppk_ctx_beat_t                        hold_q;
  ppk_ctx_beat_t                        hold_d;
  logic                                 hold_send;
  logic                                 hold_last;
  logic                                 none_left;
  logic                                 capped_valid_q;
  ppk_track_saved_t                     capped_q;
  ppk_track_saved_t                     pick_saved;
  logic                                 capped_load;
  logic                                 capped_take;
  logic                                 entry_send;
  logic                                 entry_over;
  logic                                 request_take;
  logic             [      ENTRY_W-1:0] pick_index;
  // A saved entry takes its tag again at the restore
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_entry_t                     pick_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 ctx_take;
  logic                                 ctx_entry;
  logic                                 set_q;
  logic                                 pick_valid_q;
  // A saved entry takes its tag again at the restore
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_entry_t                     pick_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 pick_load;
  // The form and class steer the conversion, the rest is copied
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_key_t                       pick_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [       BODY_W-1:0] pick_body;

  // Take context beats every cycle out of reset, except the next job's entry beats that the
  // table has no room for yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign track_lane_ctx_ready = ready_q && !load_hold;
  assign ctx_take = lane_track_ctx_valid && track_lane_ctx_ready && !lane_track_ctx.error;
  assign ctx_entry = ctx_take && (lane_track_ctx.index >= CTX_BEAT_W'(CTX_ENTRY_BEAT));
  assign restore_valid = ctx_take && (lane_track_ctx.index >= CTX_BEAT_W'(CTX_FAIL_BEAT)) &&
      (lane_track_ctx.index < CTX_BEAT_W'(CTX_ENTRY_BEAT));
  assign restore_beat = 2'(lane_track_ctx.index - CTX_BEAT_W'(CTX_FAIL_BEAT));
  assign load_valid = ctx_entry && load_cand_valid;
  assign load_drop = ctx_entry && !load_cand_valid;
  assign load_tag = lane_track_ctx.tag;

  // Unpack a restored entry
  always_comb begin
    load_entry = '0;
    load_entry.valid = 1'b1;
    load_entry.tag = lane_track_ctx.tag;
    load_entry.body = lane_track_ctx.data[BODY_W-1:0];
    load_entry.newest = lane_track_ctx.data[BODY_W+:POSM_W];
    load_entry.key = lane_track_ctx.data[KEY_LO+:$bits(ppk_track_key_t)];
    if (load_entry.key.form == FORM_BITMAP) begin
      load_entry.body = BODY_W'(anchor_bitmap(lane_track_ctx.data[BITMAP_W-1:0]));
    end
  end

  // Mark the job's entries at the request
  always_comb begin
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      owned[index] = entries[index].valid && (entries[index].tag == lane_track_save_tag);
    end
  end

  assign track_lane_save_req_ready = (state_q == SAVE_IDLE) && save_allowed;
  assign request_take = lane_track_save_req_valid && track_lane_save_req_ready;

  // Find the youngest failing byte of each class that no start of the next job can reach
  always_comb begin
    // Only the ages past the reach of a start are read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CAP_AGES-1:0] row;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      row = saved_rows[class_index];
      old_found[class_index] = 1'b0;
      old_first[class_index] = '0;
      for (int age = CAP_AGES - 1; age >= int'(REACH); age--) begin
        if (row[age]) begin
          old_found[class_index] = 1'b1;
          old_first[class_index] = OLD_W'(age - int'(REACH));
        end
      end
    end
  end

  // Test one slice of the entries a cycle for a use in the next job, by the whole rule, so the
  // live count and the dropped flag are known when the scan ends
  assign end_pos = saved_pos + POSM_W'(1);

  always_comb begin
    // Whole-entry copy, so the valid bit and the tag are not read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_entry_t  entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [POSM_W-1:0] newest_age;
    logic [BODY_W-1:0] capped;
    logic              past_horizon;
    logic              past_class;
    logic              past_clip;
    for (int slot = 0; slot < SCAN_WIDTH; slot++) begin
      entry = '0;
      // Take the slice by the one-hot step, as an AND-OR and not a priority chain
      for (int step = 0; step < SCAN_STEPS; step++) begin
        if ((step * SCAN_WIDTH + slot < TRACK_ENTRIES) && scan_q[step]) begin
          entry = entry | entries[step*SCAN_WIDTH+slot];
        end
      end
      newest_age = pos_diff(saved_pos, entry.newest);
      past_horizon = (newest_age >= POSM_W'(entry.key.horizon));
      past_class = (entry.key.form != FORM_BITMAP) && entry.key.class_en &&
          old_found[entry.key.class_id] &&
          (newest_age > POSM_W'(REACH) + POSM_W'(old_first[entry.key.class_id]));
      capped = lazy_caps(entry.body, entry.key.class_en, saved_rows[entry.key.class_id], saved_pos,
                         entry.newest);
      past_clip = (entry.key.form != FORM_BITMAP) && (&spans_gone(capped, end_pos, entry.key));
      slice_live[slot] = !past_horizon && !past_class && !past_clip;
    end
  end

  assign scan_done = scan_q[SCAN_STEPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= (SCAN_STEPS + 1)'(1) << SCAN_STEPS;
    end else if (request_take) begin
      scan_q <= (SCAN_STEPS + 1)'(1);
    end else if (!scan_done) begin
      scan_q <= scan_q << 1;
    end
  end

  always_ff @(posedge clk) begin
    for (int step = 0; step < SCAN_STEPS; step++) begin
      for (int slot = 0; slot < SCAN_WIDTH; slot++) begin
        if ((step * SCAN_WIDTH + slot < TRACK_ENTRIES) && scan_q[step]) begin
          live_q[step*SCAN_WIDTH+slot] <= slice_live[slot];
        end
      end
    end
  end

  // Offer the entries of each slice as soon as it is scanned, which is in index order
  always_comb begin
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      scanned[index] = |(scan_q >> (index / SCAN_WIDTH + 1));
    end
  end

  assign cand = pending_q & live_q & scanned;
  assign cand_any = |cand;

  // Count the live entries once the scan is done, which decides the dropped flag
  always_comb begin
    live_count = '0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      live_count = live_count + ENTRY_CNT_W'(owned_q[index] && live_q[index]);
    end
  end

  assign track_lane_save_decided = (state_q != SAVE_IDLE) && scan_done;
  assign track_lane_save_dropped = (live_count > ENTRY_CNT_W'(SAVE_ENTRIES));

  // Pick the lowest candidate still to send
  always_comb begin
    pick_index = '0;
    for (int index = TRACK_ENTRIES - 1; index >= 0; index--) begin
      if (cand[index]) begin
        pick_index = ENTRY_W'(index);
      end
    end
    pick_entry = entries[pick_index];
  end

  // Move the beats along the pick, capped, hold and output registers
  assign running = (state_q == SAVE_HIST) || (state_q == SAVE_ENTRY);
  assign out_load = !out_valid_q || lane_track_save_ready;
  assign hist_send = (state_q == SAVE_HIST) && (hist_beat_q != 2'(HIST_BEATS - 1)) && out_load;
  assign hist_hold = (state_q == SAVE_HIST) && (hist_beat_q == 2'(HIST_BEATS - 1));
  assign count_full = (count_q == 8'(SAVE_ENTRIES));
  assign none_left = scan_done && !cand_any && !pick_valid_q && !capped_valid_q;
  assign entry_send = (state_q == SAVE_ENTRY) && out_load && capped_valid_q && !count_full;
  assign entry_over = (state_q == SAVE_ENTRY) && out_load && capped_valid_q && count_full;
  assign hold_last = none_left || entry_over;
  assign hold_send = (state_q == SAVE_ENTRY) && out_load && (capped_valid_q || none_left);
  assign capped_take = entry_send || entry_over;
  assign capped_load = running && pick_valid_q && (!capped_valid_q || capped_take);
  assign pick_load = running && cand_any && (!pick_valid_q || capped_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      capped_valid_q <= 1'b0;
    end else if (!running) begin
      pick_valid_q <= 1'b0;
      capped_valid_q <= 1'b0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= 1'b1;
      end else if (capped_load) begin
        pick_valid_q <= 1'b0;
      end
      if (capped_load) begin
        capped_valid_q <= 1'b1;
      end else if (capped_take) begin
        capped_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_q <= pick_entry;
    end
  end

  // Cap the open runs and place the bitmap at the job's last position, from the history kept
  // at the job's end
  assign pick_key = pick_q.key;
  always_comb begin
    if (pick_key.form == FORM_BITMAP) begin
      pick_body = BODY_W'(align_bitmap(pick_q.body[BITMAP_W-1:0], saved_pos, pick_q.newest));
    end else begin
      pick_body = lazy_caps(pick_q.body, pick_key.class_en, saved_rows[pick_key.class_id],
                            saved_pos, pick_q.newest);
    end
  end

  always_comb begin
    pick_saved.key = pick_q.key;
    pick_saved.newest = pick_q.newest;
    pick_saved.body = pick_body;
  end

  always_ff @(posedge clk) begin
    if (capped_load) begin
      capped_q <= pick_saved;
    end
  end

  // Read the history kept for the job being saved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q <= 1'b0;
    end else if (request_take) begin
      set_q <= (saved_tag[saved_newest_set] == lane_track_save_tag) ? saved_newest_set :
          !saved_newest_set;
    end
  end

  assign save_set = set_q;
  assign save_beat = hist_beat_q;

  // Build the class failure beat of this step
  always_comb begin
    hist_beat = '0;
    hist_beat.tag = tag_q;
    hist_beat.index = CTX_BEAT_W'(CTX_FAIL_BEAT) + CTX_BEAT_W'(hist_beat_q);
    hist_beat.data = save_data;
  end

  // Build the next beat
  always_comb begin
    state_d = state_q;
    pending_d = pending_q;
    out_d = out_q;
    hold_d = hold_q;
    release_mask = '0;
    case (state_q)
      SAVE_IDLE: begin
        if (request_take) begin
          state_d = SAVE_HIST;
        end
      end
      SAVE_HIST: begin
        if (hist_send) begin
          out_d = hist_beat;
        end
        if (hist_hold) begin
          hold_d = hist_beat;
          state_d = SAVE_ENTRY;
        end
      end
      SAVE_ENTRY: begin
        if (hold_send) begin
          out_d = hold_q;
          out_d.last = hold_last;
        end
        if (entry_send) begin
          hold_d = '0;
          hold_d.tag = tag_q;
          hold_d.index = CTX_BEAT_W'(CTX_ENTRY_BEAT) + CTX_BEAT_W'(count_q);
          hold_d.data = WORD_W'(capped_q);
        end
        if (hold_send && hold_last) begin
          state_d = SAVE_DRAIN;
        end
      end
      default: begin
        if (out_load) begin
          release_mask = owned_q;
          state_d = SAVE_IDLE;
        end
      end
    endcase
    if (pick_load) begin
      pending_d[pick_index] = 1'b0;
    end
  end

  // Sequence the save
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SAVE_IDLE;
      out_valid_q <= 1'b0;
      hist_beat_q <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      if (out_load) begin
        out_valid_q <= hist_send || hold_send;
      end
      if (request_take) begin
        hist_beat_q <= '0;
      end else if (hist_send) begin
        hist_beat_q <= hist_beat_q + 2'd1;
      end
      if (request_take) begin
        count_q <= '0;
      end else if (entry_send) begin
        count_q <= count_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_take) begin
      tag_q <= lane_track_save_tag;
      owned_q <= owned;
      pending_q <= owned;
    end else begin
      pending_q <= pending_d;
    end
    if (out_load) begin
      out_q <= out_d;
    end
    if (hist_hold || entry_send) begin
      hold_q <= hold_d;
    end
  end

  assign track_lane_save_valid = out_valid_q;
  assign track_lane_save = out_q;
  assign track_lane_save_count = count_q;
  assign save_busy = (state_q != SAVE_IDLE) || out_valid_q;

endmodule
