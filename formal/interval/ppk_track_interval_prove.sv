// Interval merge proof harness

module ppk_track_interval_prove
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input logic       clk,
    input logic       end_in,
    input logic       fail_in,
    input logic [5:0] query_start,
    input logic [2:0] merge_in,
    input logic [2:0] gap_min_in,
    input logic [2:0] gap_extra_in
);

  localparam int unsigned WINDOW = 32;

  logic            [POSM_W-1:0] newest_q;
  logic            [BODY_W-1:0] body_q;
  logic            [POSM_W-1:0] newest_next;
  logic            [BODY_W-1:0] body_next;
  ppk_track_span_t [ SPANS-1:0] span_view;
  logic            [WINDOW-1:0] end_seen_q;
  logic            [WINDOW-1:0] fail_seen_q;
  logic            [       5:0] cur_q;
  logic                         started_q;
  logic                         overflow_q;
  logic                         overflow;
  logic                         retrigger;
  logic            [       2:0] merge_width;
  logic            [       2:0] gap_min;
  logic            [       3:0] gap_width;
  logic                         span_answer;
  logic                         exact_answer;
  logic            [POSM_W-1:0] start_age;
  logic            [POSM_W-1:0] near_age;
  logic            [POSM_W-1:0] far_age;
  logic          [CAP_AGES-1:0] fail_row;
  logic          [CAP_AGES-1:0] seen_row;
  ppk_track_key_t               key;

  // Fix the link for the whole trace, with the merge width at most the gap width
  assign merge_width = merge_in;
  assign gap_min = gap_min_in;
  assign gap_width = 4'(merge_in) + 4'(gap_extra_in);

  always @(posedge clk) begin
    if (started_q) begin
      assume (merge_in == $past(merge_in));
      assume (gap_min_in == $past(gap_min_in));
      assume (gap_extra_in == $past(gap_extra_in));
    end
  end

  // Give the failing bytes as ages from this position, with and without this position's own
  always_comb begin
    seen_row = '0;
    for (int age = 1; age < WINDOW; age++) begin
      if (age <= int'(cur_q)) begin
        seen_row[age] = fail_seen_q[int'(cur_q)-age];
      end
    end
    fail_row = seen_row;
    fail_row[0] = fail_in;
  end

  // Keep the runs uncapped as the table does; they are capped up to this position's failing
  // byte, as stage C does, and the update then adds this position's end
  always_comb begin
    key = '0;
    key.form = FORM_INTERVAL;
    key.class_en = 1'b1;
    key.horizon = HORIZON_W'(63);
    key.merge_width = MERGE_W'(merge_width);
  end

  ppk_track_update u_update (
      .key             (key),
      .alloc           (1'b0),
      .stored_newest   (newest_q),
      .stored_body     (lazy_caps(body_q, 1'b1, fail_row, POSM_W'(cur_q), newest_q)),
      .insert_end      (POSM_W'(cur_q)),
      .insert_cap_valid(1'b0),
      .insert_cap      ('0),
      .cur_pos         (POSM_W'(cur_q)),
      .expire_valid    (1'b0),
      .expire_horizon  ('0),
      .expire_reach    ('0),
      .fail_valid      (1'b0),
      .fail_pos        ('0),
      .newest          (newest_next),
      .body            (body_next),
      .retrigger       (retrigger),
      .overflow        (overflow)
  );

  // Read the runs as stage B does
  assign span_view = lazy_caps(body_q, 1'b1, seen_row, POSM_W'(cur_q), newest_q);

  initial begin
    started_q = 1'b0;
    cur_q = '0;
    newest_q = '0;
    body_q = '0;
    end_seen_q = '0;
    fail_seen_q = '0;
    overflow_q = 1'b0;
  end

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (cur_q < 6'(WINDOW - 1)) begin
      cur_q <= cur_q + 6'd1;
      end_seen_q[cur_q] <= end_in;
      fail_seen_q[cur_q] <= fail_in;
      if (end_in) begin
        newest_q <= newest_next;
        body_q <= body_next;
      end
      overflow_q <= overflow_q || (end_in && overflow);
    end
  end

  // Answer a start from the runs
  always_comb begin
    start_age = POSM_W'(cur_q) - POSM_W'(query_start);
    near_age = start_age + POSM_W'(1) + POSM_W'(gap_min);
    far_age = near_age + POSM_W'(gap_width);
    span_answer = 1'b0;
    for (int index = 0; index < SPANS; index++) begin
      if (span_hit(span_view[index], POSM_W'(cur_q), start_age, near_age, far_age)) begin
        span_answer = 1'b1;
      end
    end
  end

  // Answer it from every end and failing byte
  always_comb begin
    logic blocked;
    int   end_pos;
    exact_answer = 1'b0;
    blocked = 1'b0;
    for (int gap = 0; gap < WINDOW; gap++) begin
      end_pos = int'(query_start) - 1 - gap;
      if (end_pos >= 0 && end_pos < int'(cur_q)) begin
        if (!blocked && end_seen_q[end_pos] && (gap >= int'(gap_min)) &&
            (gap <= int'(gap_min) + int'(gap_width))) begin
          exact_answer = 1'b1;
        end
        if (fail_seen_q[end_pos]) begin
          blocked = 1'b1;
        end
      end
    end
  end

  // Every start up to the next position gets the same answer while no run was lost
  always @(posedge clk) begin
    if (started_q && !overflow_q && (query_start <= cur_q) && (cur_q < 6'(WINDOW - 1))) begin
      assert (span_answer == exact_answer);
    end
  end

endmodule
