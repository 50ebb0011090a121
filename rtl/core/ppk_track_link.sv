// Link test of one event

module ppk_track_link
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    // The event's key and the entry's tag and key were used by the lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_track_slot_t               slot,
    input  ppk_track_entry_t              entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [POSM_W-1:0] cur_pos,
    input  logic             [HIST_W-1:0] class_in_fail,
    input  logic             [HIST_W-1:0] class_out_fail,
    output logic                          satisfied,
    output logic             [       3:0] end_age,
    output logic                          cap_valid,
    output logic             [POSM_W-1:0] cap
);

  localparam int unsigned STARTS = 3;

  ppk_track_span_t [   SPANS-1:0]                span;
  logic            [BITMAP_W-1:0]                bitmap;
  logic            [  POSM_W-1:0]                event_age;
  logic            [  STARTS-1:0][   POSM_W-1:0] start_age;
  logic            [  STARTS-1:0][   POSM_W-1:0] near_age;
  logic            [  STARTS-1:0][   POSM_W-1:0] far_age;
  logic            [  STARTS-1:0]                start_hit;
  logic                                          blocked;
  logic            [  STARTS-1:0][LIT_LEN_W-1:0] start_back;
  logic            [  STARTS-1:0]                start_ok;

  assign span = entry.body;
  assign start_back = slot.start_back;
  assign start_ok = slot.start_ok;
  assign bitmap = entry.body[BITMAP_W-1:0];
  assign event_age = cur_pos - slot.end_pos;
  assign end_age = 4'(event_age);

  // Place each start's window of usable ends, as distances from the processed position
  always_comb begin
    for (int start = 0; start < STARTS; start++) begin
      start_age[start] = event_age + POSM_W'(start_back[start]);
      near_age[start]  = start_age[start] + POSM_W'(1) + POSM_W'(slot.gap_min);
      far_age[start]   = start_age[start] + POSM_W'(1) + POSM_W'(slot.gap_max);
    end
  end

  // Test the previous component's ends against each start
  always_comb begin
    start_hit = '0;
    blocked   = 1'b0;
    for (int start = 0; start < STARTS; start++) begin
      if (slot.comp == '0) begin
        start_hit[start] = start_ok[start];
      end else if (slot.form_in == FORM_BITMAP) begin
        blocked = 1'b0;
        for (int age = 0; age < BITMAP_W; age++) begin
          if (bitmap[age] && !blocked && (POSM_W'(age) >= near_age[start]) &&
              (POSM_W'(age) <= far_age[start])) begin
            start_hit[start] = start_ok[start];
          end
          if (slot.class_en && (POSM_W'(age) > start_age[start]) && class_in_fail[age]) begin
            blocked = 1'b1;
          end
        end
      end else begin
        for (int index = 0; index < SPANS; index++) begin
          if (span_hit(
                  span[index], cur_pos, start_age[start], near_age[start], far_age[start]
              )) begin
            start_hit[start] = start_ok[start];
          end
        end
      end
    end
    satisfied = slot.valid && (|start_hit) && ((slot.comp == '0) || entry.valid);
  end

  // Find the first failing byte of the outgoing link after the end
  always_comb begin
    cap_valid = 1'b0;
    cap = '0;
    for (int age = 0; age < 16; age++) begin
      if ((age < int'(end_age)) && slot.out_key.class_en && class_out_fail[age]) begin
        cap_valid = 1'b1;
        cap = cur_pos - POSM_W'(age);
      end
    end
  end

endmodule
