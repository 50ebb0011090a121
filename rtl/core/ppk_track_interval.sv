// Interval merge of one tracker entry

module ppk_track_interval
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  ppk_track_span_t [  SPANS-1:0] span_in,
    input  logic            [MERGE_W-1:0] merge_width,
    input  logic            [  GAP_W-1:0] gap_min,
    input  logic            [ POSM_W-1:0] end_pos,
    input  logic                          cap_valid,
    input  logic            [ POSM_W-1:0] cap,
    output ppk_track_span_t [  SPANS-1:0] span_out,
    output logic            [  SPANS-1:1] shift,
    output logic                          overflow
);

  logic            [POSM_W-1:0] newest_gap;
  logic            [POSM_W-1:0] cap_lead;
  logic            [POSM_W-1:0] first_age;
  logic                         cap_later;
  logic                         cap_abuts;
  logic                         merge;
  logic            [ SPANS-1:0] room;
  ppk_track_span_t              newest;
  ppk_track_span_t              extended;
  ppk_track_span_t              fresh;

  assign newest = span_in[0];

  // Merge into the newest run when the hole fits and no failing byte precedes the end. With no
  // gap minimum, a failing byte at the end itself leaves the run's interval abutting the new
  // end's, so the two are one as well.
  assign newest_gap = pos_diff(end_pos, newest.last);
  assign cap_lead = pos_diff(newest.cap, end_pos);
  assign cap_later = (cap_lead != '0) && !cap_lead[POSM_W-1];
  assign cap_abuts = (cap_lead == '0) && (gap_min == '0);
  assign merge = newest.valid && (!newest.cap_valid || cap_later || cap_abuts) &&
      (newest_gap <= POSM_W'(merge_width) + POSM_W'(1));

  // Extend the newest run, its first end kept within reach of the new one
  assign first_age = pos_diff(end_pos, newest.first);
  always_comb begin
    extended = newest;
    extended.last = end_pos;
    if (first_age > POSM_W'(SPAN_REACH)) begin
      extended.first = end_pos - POSM_W'(SPAN_REACH);
    end
    if (cap_abuts) begin
      extended.cap_valid = cap_valid;
      extended.cap = cap;
    end
    fresh.valid = 1'b1;
    fresh.cap_valid = cap_valid;
    fresh.cap = cap;
    fresh.last = end_pos;
    fresh.first = end_pos;
  end

  // Shift the runs newer than the first one that no longer counts, which the push drops; the
  // oldest goes when all four count
  always_comb begin
    logic            any;
    // Whole-run copy, so only the valid flag is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_span_t run;
    /* verilator lint_on UNUSEDSIGNAL */
    any = 1'b0;
    for (int index = 0; index < SPANS; index++) begin
      run = span_in[index];
      any = any || !run.valid;
      room[index] = any;
    end
  end

  always_comb begin
    span_out = span_in;
    shift = '0;
    overflow = 1'b0;
    if (merge) begin
      span_out[0] = extended;
    end else begin
      for (int index = 1; index < SPANS; index++) begin
        shift[index] = !room[index-1];
        if (shift[index]) begin
          span_out[index] = span_in[index-1];
        end
      end
      span_out[0] = fresh;
      overflow = !room[SPANS-1];
    end
  end

endmodule
