// Interval merge proof harness

// Limits. One intervals-form entry with class 0 enabled, checked by BMC to the depths of
// interval.sby: 10 steps for OVERFLOW and 8 for the answers. Byte 0 passes the class and is
// applied before the first step, and each step applies one more byte. Gap minimum 0 to 7, gap
// width (the merge width) 0 to 15 and horizon (gap maximum plus 1 to 64) are free and fixed for
// a trace. Byte 0 sits six positions before the wrap of the tracker's positions. An end is
// inserted once its own byte was applied in an earlier step, and while the applied byte is at
// most AHEAD past it, so failing bytes after it can already cap it. The marks of runs that no
// longer count are formed as stage C does or, when the last step wrote the entry for this end,
// may be that write's own. The table's free test is modelled from the specification. The window
// is too short to free an entry or to span 2^14 positions. Ends two apart give the first
// OVERFLOW that the specification asks for in step 8.

module ppk_track_interval_prove
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input logic       clk,
    input logic       fail_in,
    input logic       skip_in,
    input logic       process_in,
    input logic       end_in,
    input logic       forward_in,
    input logic [1:0] next_gap_in,
    input logic [5:0] query_back,
    input logic [2:0] gap_min_in,
    input logic [3:0] gap_width_in,
    input logic [6:0] longest_in
);

  localparam int unsigned WINDOW = 13;
  localparam int unsigned POS_W = 5;
  localparam int unsigned COUNT_W = 5;

  // Put byte 0 six positions before the wrap of the tracker's positions
  localparam logic [POSM_W-1:0] BASE = POSM_W'((1 << POSM_W) - 6);

  // Positions are from byte 0 in the harness and BASE + position in the tracker
  logic                  started_q;
  logic [   POS_W-1:0]   applied_q;
  logic [   POS_W-1:0]   next_q;
  logic                  entry_valid_q;
  logic [   POS_W-1:0]   newest_end_q;
  logic [  POSM_W-1:0]   newest_q;
  logic [  BODY_W-1:0]   body_q;
  logic [  WINDOW-1:0]   end_seen_q;
  logic [  WINDOW-1:0]   fail_seen_q;
  logic                  overflow_q;

  logic [   GAP_W-1:0]   gap_min;
  logic [   GAP_W-1:0]   gap_width;
  logic [   POS_W+1:0]   gap_max;
  logic [HORIZON_W-1:0]  horizon;
  ppk_track_key_t        key;

  logic [   POS_W-1:0]   cur_pos;
  logic [   POS_W-1:0]   end_pos;
  logic                  add_end;
  logic [  WINDOW-1:0]   fail_seen;
  logic                  end_capped;
  logic [   POS_W-1:0]   end_cap;
  logic                  freed;
  logic                  alloc;
  logic [  BODY_W-1:0]   capped_body;
  logic [  BODY_W-1:0]   stored_body;
  logic [  POSM_W-1:0]   newest_next;
  logic [  BODY_W-1:0]   body_next;
  logic [   SPANS-1:0]   stored_gone;
  logic [   SPANS-1:0]   gone_next;
  logic [   SPANS-1:0]   gone_q;
  logic [   POS_W-1:0]   next_end;
  logic [   POS_W-1:0]   next_end_q;
  logic                  wrote_q;
  logic                  retrigger;
  logic                  overflow;
  logic [ COUNT_W-1:0]   live_count;

  logic [   POS_W-1:0]   query_start;
  logic                  query_ok;
  ppk_track_span_t [SPANS-1:0] span_view;
  logic                  span_answer;
  logic                  exact_answer;

  // Fix the link for the whole trace
  assign gap_min = GAP_W'(gap_min_in);
  assign gap_width = GAP_W'(gap_width_in);
  assign gap_max = (POS_W + 2)'(gap_min_in) + (POS_W + 2)'(gap_width_in);
  assign horizon = HORIZON_W'(gap_max) + HORIZON_W'(longest_in);

  always @(posedge clk) begin
    if (started_q) begin
      assume (gap_min_in == $past(gap_min_in));
      assume (gap_width_in == $past(gap_width_in));
      assume (longest_in == $past(longest_in));
    end
  end

  always_comb begin
    assume ((longest_in >= 7'd1) && (longest_in <= 7'(MAX_LIT_LEN)));
  end

  always_comb begin
    key = '0;
    key.form = FORM_INTERVAL;
    key.class_en = 1'b1;
    key.horizon = horizon;
    key.gap_min = gap_min;
    key.merge_width = MERGE_W'(gap_width);
  end

  // Give the failing bytes as ages from a position
  function automatic logic [CAP_AGES-1:0] fail_row(input logic [WINDOW-1:0] seen,
                                                   input logic [POS_W-1:0] pos);
    fail_row = '0;
    for (int age = 0; age < WINDOW; age++) begin
      if (age <= int'(pos)) begin
        fail_row[age] = seen[int'(pos)-age];
      end
    end
  endfunction

  // Find the first failing byte after one position and up to another
  function automatic logic [POS_W:0] first_fail(input logic [WINDOW-1:0] seen,
                                                input logic [POS_W-1:0] after,
                                                input logic [POS_W-1:0] upto);
    first_fail = '0;
    for (int pos = WINDOW - 1; pos >= 0; pos--) begin
      if (seen[pos] && (POS_W'(pos) > after) && (POS_W'(pos) <= upto)) begin
        first_fail = {1'b1, POS_W'(pos)};
      end
    end
  endfunction

  // ==========================================================================
  // One step: apply the next position, skip or decide the oldest position left

  assign cur_pos = applied_q;
  assign end_pos = next_q + POS_W'(skip_in);
  assign add_end = process_in && end_in;

  always_comb begin
    fail_seen = fail_seen_q;
    fail_seen[applied_q] = fail_in;
  end

  // Keep the applied position within AHEAD of the oldest undecided one, and decide only
  // positions applied in an earlier step
  always_comb begin
    assume (cur_pos <= end_pos + POS_W'(AHEAD));
    if (skip_in || process_in) begin
      assume (end_pos - POS_W'(skip_in) < applied_q);
    end
    if (process_in) begin
      assume (end_pos < applied_q);
    end
  end

  assign {end_capped, end_cap} = first_fail(fail_seen, end_pos, cur_pos);

  // Free the entry as the table does, once the applied position is past its horizon or past the
  // cap age of the first failing byte after its newest end
  always_comb begin
    logic             after_valid;
    logic [POS_W-1:0] after_pos;
    {after_valid, after_pos} = first_fail(fail_seen, newest_end_q, cur_pos);
    freed = entry_valid_q &&
        ((POSM_W'(cur_pos - newest_end_q) > POSM_W'(horizon) + POSM_W'(SLACK)) ||
         (after_valid && (POSM_W'(cur_pos - after_pos) > POSM_W'(REACH + SLACK))));
    alloc = !entry_valid_q || freed;
  end

  // Cap the stored runs up to the position before this one, as stages B and C do
  assign capped_body = lazy_caps(body_q, 1'b1, fail_row(fail_seen_q, applied_q - POS_W'(1)),
                                 BASE + POSM_W'(applied_q - POS_W'(1)), newest_q);
  assign stored_body = alloc ? '0 : capped_body;

  // Mark the runs that no longer count as stage C does, or take the marks of the last write,
  // made against the next group's end
  assign next_end = end_pos + POS_W'(1) + POS_W'(next_gap_in);
  assign stored_gone = (forward_in && wrote_q && (end_pos == next_end_q)) ? gone_q :
      spans_gone(stored_body, BASE + POSM_W'(end_pos), key);

  ppk_track_update u_update (
      .key             (key),
      .alloc           (alloc),
      .stored_newest   (newest_q),
      .stored_body     (stored_body),
      .stored_gone     (stored_gone),
      .insert_end      (BASE + POSM_W'(end_pos)),
      .insert_cap_valid(end_capped),
      .insert_cap      (BASE + POSM_W'(end_cap)),
      .fail_valid      (fail_in),
      .fail_pos        (BASE + POSM_W'(cur_pos)),
      .next_end        (BASE + POSM_W'(next_end)),
      .newest          (newest_next),
      .body            (body_next),
      .body_gone       (gone_next),
      .retrigger       (retrigger),
      .overflow        (overflow)
  );

  initial begin
    started_q = 1'b0;
    applied_q = POS_W'(1);
    next_q = '0;
    entry_valid_q = 1'b0;
    newest_end_q = '0;
    newest_q = '0;
    body_q = '0;
    end_seen_q = '0;
    fail_seen_q = '0;
    overflow_q = 1'b0;
    gone_q = '0;
    next_end_q = '0;
    wrote_q = 1'b0;
  end

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (applied_q < POS_W'(WINDOW - 1)) begin
      applied_q <= applied_q + POS_W'(1);
      next_q <= end_pos + POS_W'(process_in);
      fail_seen_q <= fail_seen;
      if (freed) begin
        entry_valid_q <= 1'b0;
      end
      if (add_end) begin
        entry_valid_q <= 1'b1;
        newest_end_q <= end_pos;
        newest_q <= newest_next;
        body_q <= body_next;
        end_seen_q[end_pos] <= 1'b1;
      end
      overflow_q <= overflow_q || (add_end && overflow);
      wrote_q <= add_end;
      gone_q <= gone_next;
      next_end_q <= next_end;
    end
  end

  // ==========================================================================
  // Intervals that count at the new end, from the ends and the failing bytes up to it

  always_comb begin
    logic               have;
    logic [POS_W+2:0]   top;
    logic               live;
    logic [POS_W+2:0]   low;
    logic [POS_W+2:0]   high;
    logic               capped;
    logic [POS_W-1:0]   cap;
    have = 1'b0;
    top = '0;
    live = 1'b0;
    live_count = '0;

    // Merge the allowed starts of the older ends in order
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (end_seen_q[pos] && (POS_W'(pos) < end_pos)) begin
        {capped, cap} = first_fail(fail_seen_q, POS_W'(pos), end_pos);
        low = (POS_W + 3)'(pos) + (POS_W + 3)'(1) + (POS_W + 3)'(gap_min_in);
        high = (POS_W + 3)'(pos) + (POS_W + 3)'(1) + (POS_W + 3)'(gap_max);
        if (capped && ((POS_W + 3)'(cap) < high)) begin
          high = (POS_W + 3)'(cap);
        end
        if (low <= high) begin
          if (!have || (low > top + (POS_W + 3)'(1))) begin
            live_count = live_count + COUNT_W'(have && live);
          end
          have = 1'b1;
          top = high;
          live = (POS_W + 3)'(end_pos) < top + (POS_W + 3)'(longest_in);
        end
      end
    end

    // Add the new end, alone or merged into the newest interval
    low = (POS_W + 3)'(end_pos) + (POS_W + 3)'(1) + (POS_W + 3)'(gap_min_in);
    if (!have || (low > top + (POS_W + 3)'(1))) begin
      live_count = live_count + COUNT_W'(have && live);
    end
    live_count = live_count + COUNT_W'(1);
  end

  // A fifth interval that counts sets OVERFLOW, and nothing else does
`ifdef PPK_PROVE_OVERFLOW
  always_comb begin
    if ((applied_q < POS_W'(WINDOW - 1)) && add_end && !overflow_q) begin
      assert (overflow == (live_count > COUNT_W'(SPANS)));
    end
  end
`endif

  // ==========================================================================
  // Starts of an event at the oldest undecided position, once that position is applied

  assign query_start = next_q - POS_W'(query_back);
  assign query_ok = (POS_W'(query_back) <= next_q) && (7'(query_back) < longest_in) &&
      (next_q < applied_q) && (query_back < 6'(WINDOW));

  // Answer a start from the runs
  always_comb begin
    logic [POSM_W-1:0] read_pos;
    logic [POSM_W-1:0] start_age;
    logic [POSM_W-1:0] near_age;
    logic [POSM_W-1:0] far_age;
    read_pos = BASE + POSM_W'(applied_q - POS_W'(1));
    span_view = entry_valid_q ? capped_body : '0;
    start_age = POSM_W'(applied_q - POS_W'(1) - query_start);
    near_age = start_age + POSM_W'(1) + POSM_W'(gap_min);
    far_age = near_age + POSM_W'(gap_width);
    span_answer = 1'b0;
    for (int index = 0; index < SPANS; index++) begin
      if (span_hit(span_view[index], read_pos, start_age, near_age, far_age)) begin
        span_answer = 1'b1;
      end
    end
  end

  // Answer it from every end and failing byte
  always_comb begin
    logic             blocked;
    logic [POS_W+1:0] gap;
    exact_answer = 1'b0;
    blocked = 1'b0;
    for (int pos = WINDOW - 1; pos >= 0; pos--) begin
      if (POS_W'(pos) < query_start) begin
        gap = (POS_W + 2)'(query_start - POS_W'(1) - POS_W'(pos));
        if (!blocked && end_seen_q[pos] && (gap >= (POS_W + 2)'(gap_min_in)) &&
            (gap <= gap_max)) begin
          exact_answer = 1'b1;
        end
        if (fail_seen_q[pos]) begin
          blocked = 1'b1;
        end
      end
    end
  end

  // Every start gets the same answer while no run was lost
`ifdef PPK_PROVE_ANSWER
  always_comb begin
    if (query_ok && !overflow_q) begin
      assert (span_answer == exact_answer);
    end
  end
`endif

endmodule
