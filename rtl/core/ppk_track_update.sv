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
    input  logic           [   SPANS-1:0] stored_gone,
    input  logic           [  POSM_W-1:0] insert_end,
    input  logic                          insert_cap_valid,
    input  logic           [  POSM_W-1:0] insert_cap,
    input  logic                          fail_valid,
    input  logic           [  POSM_W-1:0] fail_pos,
    input  logic           [  POSM_W-1:0] next_end,
    output logic           [  POSM_W-1:0] newest,
    output logic           [  BODY_W-1:0] body,
    output logic           [   SPANS-1:0] body_gone,
    output logic                          retrigger,
    output logic                          overflow
);

  ppk_track_span_t [   SPANS-1:0] span_base;
  ppk_track_span_t [   SPANS-1:0] span_fresh;
  ppk_track_span_t [   SPANS-1:0] span_merged;
  ppk_track_span_t [   SPANS-1:0] span_live;
  ppk_track_span_t [   SPANS-1:0] span_kept;
  logic            [   SPANS-1:1] merge_shift;
  logic            [BITMAP_W-1:0] bitmap_live;
  logic            [  POSM_W-1:0] bitmap_shift;
  logic                           merge_overflow;
  logic                           counter_live;
  logic            [   SPANS-1:0] kept_gone;
  // Whole-run copy, so only some fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_span_t                body_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // Cap open runs at the first failing byte of this cycle's advance
  function automatic logic [BODY_W-1:0] cap_open(input logic [BODY_W-1:0] runs,
                                                 input logic fail_any,
                                                 input logic [POSM_W-1:0] fail_first);
    ppk_track_span_t [SPANS-1:0] span;
    ppk_track_span_t             run;
    span = runs;
    for (int index = 0; index < SPANS; index++) begin
      run = span[index];
      if (fail_any && run.valid && !run.cap_valid) begin
        run.cap_valid = 1'b1;
        run.cap = fail_first;
      end
      span[index] = run;
    end
    return BODY_W'(span);
  endfunction

  // Drop the runs that no longer count at the new end, as stage C found them on this copy
  always_comb begin
    ppk_track_span_t run;
    span_base = stored_body;
    for (int index = 0; index < SPANS; index++) begin
      run = span_base[index];
      run.valid = run.valid && !stored_gone[index];
      span_base[index] = run;
    end
  end

  // Merge the new end into the intervals
  ppk_track_interval u_interval (
      .span_in    (span_base),
      .merge_width(key.merge_width),
      .gap_min    (key.gap_min),
      .end_pos    (insert_end),
      .cap_valid  (insert_cap_valid),
      .cap        (insert_cap),
      .span_out   (span_merged),
      .shift      (merge_shift),
      .overflow   (merge_overflow)
  );

  // Keep the counter's end while it counts
  assign counter_live = span_base[0].valid;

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
    if (alloc) begin
      span_live = span_fresh;
    end
    span_live = cap_open(span_live, fail_valid, fail_pos);
  end

  // Start an allocated entry with the new end alone, already capped by this cycle's failure
  always_comb begin
    newest = insert_end;
    if (alloc) begin
      body = (key.form == FORM_BITMAP) ? BODY_W'(1) : BODY_W'(span_live);
    end else if (key.form == FORM_BITMAP) begin
      body = BODY_W'(bitmap_live);
    end else begin
      body = BODY_W'(span_live);
      if (retrigger) begin
        newest = stored_newest;
      end
    end
  end

  // Find the written runs that no longer count at the end of the group behind, for its copy.
  // The runs kept from the stored copy are tested before the merge picks them, and only the
  // new or extended run after it.
  assign span_kept = cap_open(span_base, fail_valid, fail_pos);

  always_comb begin
    for (int index = 0; index < SPANS; index++) begin
      kept_gone[index] = span_gone(span_kept[index], next_end, key);
    end
  end

  always_comb begin
    logic [SPANS-1:1] pick_newer;
    // Whole-run copy, so only the valid flag is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_span_t  run;
    /* verilator lint_on UNUSEDSIGNAL */
    body_first = span_live[0];
    pick_newer = '0;
    if ((key.form != FORM_COUNTER) && !alloc) begin
      pick_newer = merge_shift;
    end
    body_gone[0] = span_gone(body_first, next_end, key);
    for (int index = 1; index < SPANS; index++) begin
      run = span_live[index];
      body_gone[index] = !run.valid ||
          (pick_newer[index] ? kept_gone[index-1] : kept_gone[index]);
    end

    // Mark no runs in a bitmap, whose bits read as runs mean nothing
    if (key.form == FORM_BITMAP) begin
      body_gone = '0;
    end
  end

endmodule
