// Tracker entry

module ppk_track_entry
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic               [           TAG_W-1:0] cur_tag,
    input  logic               [          POSM_W-1:0] cur_pos,
    input  ppk_track_advance_t                        advance,
    input  logic               [EVENTS_PER_CYCLE-1:0] insert_hit,
    input  ppk_track_insert_t  [EVENTS_PER_CYCLE-1:0] insert,
    input  logic               [          POSM_W-1:0] insert_end,
    input  logic               [           AGE_W-1:0] insert_age,
    input  logic                                      load_valid,
    input  ppk_track_entry_t                          load_entry,
    input  logic                                      clear_valid,
    input  logic               [           TAG_W-1:0] clear_tag,
    input  logic                                      release_valid,
    output ppk_track_entry_t                          entry,
    output logic                                      retrigger,
    output logic                                      overflow
);

  logic                                         valid_q;
  logic              [   TAG_W-1:0]             tag_q;
  ppk_track_key_t                               key_q;
  logic              [  POSM_W-1:0]             newest_q;
  logic              [  BODY_W-1:0]             body_q;
  ppk_track_entry_t                             entry_q;
  ppk_track_entry_t                             entry_d;
  logic                                         entry_en;
  logic                                         current;
  logic                                         step;
  logic                                         insert_sel;
  logic                                         alloc;
  ppk_track_key_t                               stored;
  ppk_track_insert_t                            insert_mux;
  ppk_track_key_t                               key;
  ppk_track_span_t   [   SPANS-1:0]             span_base;
  ppk_track_span_t   [   SPANS-1:0]             span_fresh;
  logic              [BITMAP_W-1:0]             bitmap_base;
  ppk_track_span_t   [   SPANS-1:0]             span_merged;
  ppk_track_span_t   [   SPANS-1:0]             span_live;
  logic              [BITMAP_W-1:0]             bitmap_live;
  logic              [BITMAP_W-1:0]             bitmap_bit;
  logic              [  BODY_W-1:0]             body_next;
  logic                                         merge_overflow;
  logic                                         counter_live;
  logic              [  POSM_W-1:0]             counter_age;
  logic              [  POSM_W-1:0]             counter_cap_age;
  logic                                         class_fail;
  logic              [  POSM_W-1:0]             class_fail_pos;
  logic                                         occupied;
  logic              [ CLASSES-1:0]             fail_any;
  logic              [ CLASSES-1:0][POSM_W-1:0] fail_first;
  logic              [ CLASS_W-1:0]             class_id;
  // Whole-record copy, so only some fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_span_t                              counter_run;
  /* verilator lint_on UNUSEDSIGNAL */
  ppk_track_span_t                              counter_new;

  assign entry = entry_q;
  assign current = entry_q.valid && (entry_q.tag == cur_tag);
  assign step = advance.valid && current;

  // Select the insert aimed at this entry
  always_comb begin
    insert_sel = |insert_hit;
    insert_mux = '0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      if (insert_hit[slot]) begin
        insert_mux = insert_mux | insert[slot];
      end
    end
  end

  // Do the arithmetic on the stored key and body, which are early, and let the late insert
  // select and allocation only steer the muxes at the end. An allocated entry starts empty,
  // so none of that arithmetic matters for it.
  assign alloc = insert_sel && insert_mux.alloc;
  assign stored = entry_q.key;
  assign key = alloc ? insert_mux.key : stored;
  assign fail_any = advance.fail_any;
  assign fail_first = advance.fail_first;
  assign class_id = stored.class_id;
  assign class_fail = advance.valid && stored.class_en && fail_any[class_id];
  assign class_fail_pos = fail_first[class_id];

  // Expire runs that no event in flight can still use
  always_comb begin
    ppk_track_span_t run;
    run = '0;
    span_base = entry_q.body;
    if (step && (stored.form != FORM_BITMAP)) begin
      for (int index = 0; index < SPANS; index++) begin
        run = span_base[index];
        if ((POSM_W'(cur_pos - run.last) > POSM_W'(stored.horizon) + POSM_W'(SLACK)) ||
            (run.cap_valid && (POSM_W'(cur_pos - run.cap) > POSM_W'(REACH + SLACK)))) begin
          run.valid = 1'b0;
        end
        span_base[index] = run;
      end
    end
  end

  // Merge a new end into the intervals
  ppk_track_interval u_interval (
      .span_in    (span_base),
      .merge_width(stored.merge_width),
      .horizon    (stored.horizon),
      .end_pos    (insert_end),
      .cap_valid  (insert_mux.cap_valid),
      .cap        (insert_mux.cap),
      .span_out   (span_merged),
      .overflow   (merge_overflow)
  );

  // Keep the counter's end while it is live. The insert trails the processed position, so
  // the cap can lie after the new end, where it wraps negative and must not count.
  assign counter_run = span_base[0];
  assign counter_age = insert_end - counter_run.last;
  assign counter_cap_age = insert_end - counter_run.cap;
  assign counter_live = counter_run.valid && (counter_age <= POSM_W'(stored.horizon)) &&
      !(counter_run.cap_valid && !counter_cap_age[POSM_W-1] &&
        (counter_cap_age > POSM_W'(REACH)));

  always_comb begin
    counter_new.valid = 1'b1;
    counter_new.cap_valid = insert_mux.cap_valid;
    counter_new.cap = insert_mux.cap;
    counter_new.last = insert_end;
    counter_new.first = insert_end;
    span_fresh = '0;
    span_fresh[0] = counter_new;
  end

  // Slide the bitmap with the position, and place the new end in it
  assign bitmap_base = step ? (BITMAP_W'(entry_q.body[BITMAP_W-1:0]) << advance.delta) :
      BITMAP_W'(entry_q.body[BITMAP_W-1:0]);
  assign bitmap_bit = BITMAP_W'(1) << (7'(insert_age) + 7'(advance.valid ? advance.delta : 3'd0));

  // Update a live entry's body for its own form
  always_comb begin
    ppk_track_span_t run;
    run = '0;
    span_live = span_base;
    bitmap_live = bitmap_base;
    retrigger = 1'b0;
    overflow = 1'b0;
    case (stored.form)
      FORM_BITMAP: begin
        if (insert_sel) begin
          bitmap_live = bitmap_live | bitmap_bit;
        end
      end
      FORM_COUNTER: begin
        if (insert_sel) begin
          if (counter_live) begin
            retrigger = !alloc;
          end else begin
            span_live = span_fresh;
          end
        end
      end
      default: begin
        if (insert_sel) begin
          span_live = span_merged;
          overflow  = merge_overflow && !alloc;
        end
      end
    endcase

    // Cap open runs at the first failing byte of this cycle
    if (class_fail && current) begin
      for (int index = 0; index < SPANS; index++) begin
        run = span_live[index];
        if (run.valid && !run.cap_valid) begin
          run.cap_valid = 1'b1;
          run.cap = class_fail_pos;
        end
        span_live[index] = run;
      end
    end
  end

  // Free the entry once nothing in it can be used
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_span_t run;
    /* verilator lint_on UNUSEDSIGNAL */
    occupied = 1'b0;
    for (int index = 0; index < SPANS; index++) begin
      run = span_live[index];
      occupied = occupied | run.valid;
    end
    if (stored.form == FORM_BITMAP) begin
      occupied = (bitmap_live != '0);
    end
  end

  // Start an allocated entry with the new end alone, already capped by this cycle's failure
  always_comb begin
    body_next = (stored.form == FORM_BITMAP) ? BODY_W'(bitmap_live) : BODY_W'(span_live);
    if (alloc) begin
      body_next = (insert_mux.key.form == FORM_BITMAP) ? BODY_W'(bitmap_bit) : BODY_W'(span_fresh);
    end
  end

  // Choose the next state
  always_comb begin
    entry_d  = entry_q;
    entry_en = 1'b0;
    if (load_valid) begin
      entry_d = load_entry;
      entry_d.valid = 1'b1;
      entry_en = 1'b1;
    end else if (release_valid || (clear_valid && entry_q.valid && (entry_q.tag == clear_tag))) begin
      entry_d.valid = 1'b0;
      entry_en = 1'b1;
    end else if (insert_sel || step) begin
      entry_en = 1'b1;
      entry_d.valid = occupied || insert_sel;
      entry_d.tag = cur_tag;
      entry_d.key = key;
      if (insert_sel && !retrigger) begin
        entry_d.newest = insert_end;
      end
      entry_d.body = body_next;
    end
  end

  // Hold entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (entry_en) begin
      valid_q <= entry_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_en) begin
      tag_q <= entry_d.tag;
      key_q <= entry_d.key;
      newest_q <= entry_d.newest;
      body_q <= entry_d.body;
    end
  end

  always_comb begin
    entry_q.valid = valid_q;
    entry_q.tag = tag_q;
    entry_q.key = key_q;
    entry_q.newest = newest_q;
    entry_q.body = body_q;
  end

endmodule
