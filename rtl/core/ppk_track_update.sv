// Tracker entry update of one event slot

module ppk_track_update
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    // The rule and component only address the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_track_key_t                key,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          alloc,
    input  logic           [  POSM_W-1:0] stored_newest,
    input  logic           [  BODY_W-1:0] stored_body,
    input  logic           [  POSM_W-1:0] insert_end,
    input  logic                          insert_cap_valid,
    input  logic           [  POSM_W-1:0] insert_cap,
    input  logic           [  POSM_W-1:0] cur_pos,
    input  logic                          expire_valid,
    input  logic           [  POSM_W-1:0] expire_horizon,
    input  logic           [  POSM_W-1:0] expire_reach,
    input  logic                          fail_valid,
    input  logic           [  POSM_W-1:0] fail_pos,
    output logic           [  POSM_W-1:0] newest,
    output logic           [  BODY_W-1:0] body,
    output logic                          retrigger,
    output logic                          overflow
);

  ppk_track_span_t [   SPANS-1:0] span_base;
  ppk_track_span_t [   SPANS-1:0] span_fresh;
  ppk_track_span_t [   SPANS-1:0] span_merged;
  ppk_track_span_t [   SPANS-1:0] span_live;
  logic            [BITMAP_W-1:0] bitmap_live;
  logic            [  POSM_W-1:0] bitmap_shift;
  logic                           merge_overflow;
  logic            [  POSM_W-1:0] start_floor;
  logic                           counter_live;
  logic            [  POSM_W-1:0] counter_age;
  logic            [  POSM_W-1:0] counter_cap_age;
  // Whole-record copy, so only some fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_span_t                counter_run;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the least gap minimum of the link out that the horizon and merge width allow, since
  // the record carries none: the horizon less the merge width and the longest literal, or none
  // once the merge width is limited
  always_comb begin
    logic [HORIZON_W:0] floor;
    floor = (HORIZON_W + 1)'(key.horizon) - (HORIZON_W + 1)'(key.merge_width) -
        (HORIZON_W + 1)'(MAX_LIT_LEN);
    start_floor = (floor[HORIZON_W] || (key.merge_width == '1)) ? '0 : POSM_W'(floor);
  end

  // Drop the runs that no event in flight can use, from a copy whose open runs are capped up
  // to this position. Expiry is judged from the position of the last advance, as the entries
  // did at each advance, so that the counter and overflow tests below see the same runs. The
  // limits come with the age since that advance already added, from stage C. A run capped
  // before its first allowed start holds no start at all.
  always_comb begin
    ppk_track_span_t run;
    run = '0;
    span_base = stored_body;
    for (int index = 0; index < SPANS; index++) begin
      run = span_base[index];
      if (expire_valid && ((pos_diff(cur_pos, run.last) > expire_horizon) ||
          (run.cap_valid && (pos_diff(cur_pos, run.cap) > expire_reach)))) begin
        run.valid = 1'b0;
      end
      if (run.cap_valid && (pos_diff(run.cap, run.first) <= start_floor)) begin
        run.valid = 1'b0;
      end
      span_base[index] = run;
    end
  end

  // Merge the new end into the intervals
  ppk_track_interval u_interval (
      .span_in    (span_base),
      .merge_width(key.merge_width),
      .horizon    (key.horizon),
      .end_pos    (insert_end),
      .cap_valid  (insert_cap_valid),
      .cap        (insert_cap),
      .span_out   (span_merged),
      .overflow   (merge_overflow)
  );

  // Keep the counter's end while it is live. The insert trails the processed position, so
  // the cap can lie after the new end, where it wraps negative and must not count.
  assign counter_run = span_base[0];
  assign counter_age = pos_diff(insert_end, counter_run.last);
  assign counter_cap_age = pos_diff(insert_end, counter_run.cap);
  assign counter_live = counter_run.valid && (counter_age <= POSM_W'(key.horizon)) &&
      !(counter_run.cap_valid && !counter_cap_age[POSM_W-1] &&
        (counter_cap_age > POSM_W'(REACH)));

  always_comb begin
    span_fresh = '0;
    span_fresh[0].valid = 1'b1;
    span_fresh[0].cap_valid = insert_cap_valid;
    span_fresh[0].cap = insert_cap;
    span_fresh[0].last = insert_end;
    span_fresh[0].first = insert_end;
  end

  // Move the bitmap to the new end and set its bit 0
  assign bitmap_shift = pos_diff(insert_end, stored_newest);
  assign bitmap_live = (bitmap_shift >= POSM_W'(BITMAP_W)) ? BITMAP_W'(1) :
      ((BITMAP_W'(stored_body[BITMAP_W-1:0]) << bitmap_shift) | BITMAP_W'(1));

  // Update the runs for the entry's own form
  always_comb begin
    ppk_track_span_t run;
    run = '0;
    span_live = span_base;
    retrigger = 1'b0;
    overflow = 1'b0;
    if (key.form == FORM_COUNTER) begin
      if (counter_live) begin
        retrigger = !alloc;
      end else begin
        span_live = span_fresh;
      end
    end else if (key.form != FORM_BITMAP) begin
      span_live = span_merged;
      overflow  = merge_overflow && !alloc;
    end

    // Cap open runs at the first failing byte of this cycle's advance
    if (fail_valid) begin
      for (int index = 0; index < SPANS; index++) begin
        run = span_live[index];
        if (run.valid && !run.cap_valid) begin
          run.cap_valid = 1'b1;
          run.cap = fail_pos;
        end
        span_live[index] = run;
      end
    end
  end

  // Start an allocated entry with the new end alone, already capped by this cycle's failure
  always_comb begin
    newest = insert_end;
    if (alloc) begin
      body = (key.form == FORM_BITMAP) ? BODY_W'(1) : BODY_W'(span_fresh);
    end else if (key.form == FORM_BITMAP) begin
      body = BODY_W'(bitmap_live);
    end else begin
      body = BODY_W'(span_live);
      if (retrigger) begin
        newest = stored_newest;
      end
    end
  end

endmodule
