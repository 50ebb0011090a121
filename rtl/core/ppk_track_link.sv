// Link test of one event

module ppk_track_link
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    // The event's key and the entry's tag and key were used by the lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_track_slot_t                             slot,
    input  ppk_track_entry_t                            entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [  POSM_W-1:0]             cur_pos,
    input  logic             [  STARTS-1:0][POSM_W-1:0] start_age,
    input  logic             [  STARTS-1:0][POSM_W-1:0] near_age,
    input  logic             [  STARTS-1:0][POSM_W-1:0] far_age,
    input  logic             [CAP_AGES-1:0]             class_in_fail,
    input  logic             [FORWARDS-1:0]             forward_valid,
    input  logic             [FORWARDS-1:0][ AGE_W-1:0] forward_age,
    output logic                                        satisfied
);

  ppk_track_span_t [   SPANS-1:0] span;
  logic            [BITMAP_W-1:0] bitmap;
  logic            [  STARTS-1:0] start_ok;
  logic            [  POSM_W-1:0] newest_age;
  logic            [CAP_AGES-1:0] fail_after;
  logic            [  STARTS-1:0] open_blocked;
  logic            [  STARTS-1:0] entry_hit;
  logic            [  STARTS-1:0] forward_hit;

  // Take the entry as stored: the bitmap is placed at this position here, and the open runs
  // are tested against the failing bytes after the newest end, where the stored form would
  // cap them
  assign span = entry.body;
  assign bitmap = align_bitmap(entry.body[BITMAP_W-1:0], cur_pos, entry.newest);
  assign start_ok = slot.start_ok;
  assign newest_age = cur_pos - entry.newest;

  // Find the failing bytes between each start and the newest end, which block every open run
  always_comb begin
    logic [CAP_AGES-1:0] older;
    for (int age = 0; age < CAP_AGES; age++) begin
      fail_after[age] = class_in_fail[age] && (POSM_W'(age) < newest_age);
    end
    for (int start = 0; start < STARTS; start++) begin
      for (int age = 0; age < CAP_AGES; age++) begin
        older[age] = POSM_W'(age) > start_age[start];
      end
      open_blocked[start] = slot.class_en && ((fail_after & older) != '0);
    end
  end

  // Test the previous component's ends against each start. A bitmap end is usable up to
  // the first failing byte older than the start; that byte is spread to every older age
  // in log steps rather than scanned age by age.
  always_comb begin
    logic [BITMAP_W-1:0] window;
    logic [BITMAP_W-1:0] failing;
    logic [BITMAP_W-1:0] blocked;
    entry_hit = '0;
    for (int start = 0; start < STARTS; start++) begin
      for (int age = 0; age < BITMAP_W; age++) begin
        window[age]  = (POSM_W'(age) >= near_age[start]) && (POSM_W'(age) <= far_age[start]);
        failing[age] = slot.class_en && class_in_fail[age] && (POSM_W'(age) > start_age[start]);
      end
      blocked = failing << 1;
      for (int shift = 1; shift < BITMAP_W; shift = shift * 2) begin
        blocked = blocked | (blocked << shift);
      end
      if (slot.form_in == FORM_BITMAP) begin
        if ((bitmap & window & ~blocked) != '0) begin
          entry_hit[start] = start_ok[start];
        end
      end else begin
        for (int index = 0; index < SPANS; index++) begin
          if (span_hit(
                  span[index], cur_pos, start_age[start], near_age[start], far_age[start]
              ) && (span[index].cap_valid || !open_blocked[start])) begin
            entry_hit[start] = start_ok[start];
          end
        end
      end
    end
  end

  // Test the ends still on their way into the entry, against the history itself
  always_comb begin
    logic clean;
    forward_hit = '0;
    for (int start = 0; start < STARTS; start++) begin
      for (int source = 0; source < FORWARDS; source++) begin
        clean = 1'b1;
        for (int age = 0; age < (1 << AGE_W); age++) begin
          if (slot.class_en && class_in_fail[age] && (POSM_W'(age) > start_age[start]) &&
              (AGE_W'(age) < forward_age[source])) begin
            clean = 1'b0;
          end
        end
        if (forward_valid[source] && clean && (POSM_W'(forward_age[source]) >= near_age[start]) &&
            (POSM_W'(forward_age[source]) <= far_age[start])) begin
          forward_hit[start] = start_ok[start];
        end
      end
    end
  end

  assign satisfied = slot.valid && ((slot.comp == '0) ? (|start_ok) :
      ((entry.valid && (|entry_hit)) || (|forward_hit)));

endmodule
