// Interval merge of one tracker entry

module ppk_track_interval
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  ppk_track_span_t [    SPANS-1:0] span_in,
    input  logic            [  MERGE_W-1:0] merge_width,
    input  logic            [HORIZON_W-1:0] horizon,
    input  logic            [   POSM_W-1:0] end_pos,
    input  logic                            cap_valid,
    input  logic            [   POSM_W-1:0] cap,
    output ppk_track_span_t [    SPANS-1:0] span_out,
    output logic                            overflow
);

  logic            [POSM_W-1:0] newest_gap;
  logic            [POSM_W-1:0] cap_lead;
  logic                         cap_later;
  logic                         merge;
  logic            [POSM_W-1:0] oldest_age;
  logic            [POSM_W-1:0] oldest_cap_age;
  logic                         oldest_live;
  ppk_track_span_t              newest;
  // The oldest run's first end is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_track_span_t              oldest;
  /* verilator lint_on UNUSEDSIGNAL */
  ppk_track_span_t              extended;
  ppk_track_span_t              fresh;

  assign newest = span_in[0];
  assign oldest = span_in[SPANS-1];

  // Merge into the newest run when the hole fits and no failing byte precedes the end
  assign newest_gap = pos_diff(end_pos, newest.last);
  assign cap_lead = pos_diff(newest.cap, end_pos);
  assign cap_later = (cap_lead != '0) && !cap_lead[POSM_W-1];
  assign merge = newest.valid && (!newest.cap_valid || cap_later) &&
      (newest_gap <= POSM_W'(merge_width) + POSM_W'(1));

  // Check whether the oldest run can still serve a later start; a cap after the end wraps
  // negative and kills nothing
  assign oldest_age = pos_diff(end_pos, oldest.last);
  assign oldest_cap_age = pos_diff(end_pos, oldest.cap);
  assign oldest_live = oldest.valid && (oldest_age <= POSM_W'(horizon)) &&
      !(oldest.cap_valid && !oldest_cap_age[POSM_W-1] && (oldest_cap_age > POSM_W'(REACH)));

  always_comb begin
    extended = newest;
    extended.last = end_pos;
    fresh.valid = 1'b1;
    fresh.cap_valid = cap_valid;
    fresh.cap = cap;
    fresh.last = end_pos;
    fresh.first = end_pos;
  end

  // Extend the newest run or push a new one
  always_comb begin
    span_out = span_in;
    overflow = 1'b0;
    if (merge) begin
      span_out[0] = extended;
    end else begin
      for (int index = SPANS - 1; index > 0; index--) begin
        span_out[index] = span_in[index-1];
      end
      span_out[0] = fresh;
      overflow = oldest_live;
    end
  end

endmodule
