// Tracker definitions

package ppk_track_pkg;

  import ppk_pkg::*;

  // Table sizes
  localparam int unsigned SPANS = 4;
  localparam int unsigned POSM_W = 14;
  // A bitmap's free test reads the position after the next advance, up to AHEAD + 4 past an
  // end in flight, so the bitmap keeps 63 + 1 positions beyond that
  localparam int unsigned BITMAP_W = 76;
  localparam int unsigned HIST_W = 128;
  localparam int unsigned SAVE_HIST_W = 64;
  localparam int unsigned MERGE_W = GAP_W;
  localparam int unsigned ENTRY_W = (TRACK_ENTRIES > 1) ? $clog2(TRACK_ENTRIES) : 1;
  localparam int unsigned ENTRY_CNT_W = $clog2(TRACK_ENTRIES + 1);
  localparam int unsigned EVENT_W = $clog2(EVENTS_PER_CYCLE);

  // Positions a class byte may lie past the oldest unprocessed event. Seven lets the beat
  // after an event's own beat go in the event's issue cycle, so events cost no class cycles.
  localparam int unsigned AHEAD = 7;

  // Starts of one event, inserts forwarded to the test stage, and the width of a recent age
  localparam int unsigned STARTS = 3;
  localparam int unsigned FORWARDS = 2 * EVENTS_PER_CYCLE;
  localparam int unsigned AGE_W = 4;

  // Largest distance from the oldest event in flight to the processed position
  localparam int unsigned SLACK = 8;

  // Largest end minus start of one substring (exact literal of 64 bytes)
  localparam int unsigned REACH = MAX_LIT_LEN - 1;

  // Oldest first end a merge keeps: widest gap + 1, longest match, and 64 for the slack
  localparam int unsigned SPAN_REACH = (1 << GAP_W) + MAX_LIT_LEN + 64;

  // History ages that can still hold a failing byte after a live entry's newest end: an entry
  // is freed once such a byte is more than REACH + SLACK old at an advance, and the next
  // advance moves it by up to four
  localparam int unsigned CAP_AGES = REACH + SLACK + 1 + LANE_BYTES;

  // Entries kept free for the next flow's restore, and those left to the current job and the
  // job before it
  localparam int unsigned LOAD_RESERVE = (TRACK_ENTRIES >= 4 * CTX_MAX_ENTRIES) ?
      CTX_MAX_ENTRIES : TRACK_ENTRIES / 4;
  localparam int unsigned EVENT_RESERVE = LOAD_RESERVE + 2 * EVENTS_PER_CYCLE + 1;
  localparam int unsigned USABLE_ENTRIES = TRACK_ENTRIES - EVENT_RESERVE;

  // Keep no more entries in a save than a restore can take beside a job that holds all of its
  // own. The five entries offered in one cycle are held back from the next cycle's picks and the
  // highest free entry goes to the restore, so a job's last allocation needs seven free entries.
  localparam int unsigned SAVE_ENTRIES =
      (CTX_MAX_ENTRIES < EVENT_RESERVE - EVENTS_PER_CYCLE - 2) ?
      CTX_MAX_ENTRIES : EVENT_RESERVE - EVENTS_PER_CYCLE - 2;

  // One merged run of ends, with the first failing byte of the link class after it
  typedef struct packed {
    logic              valid;
    logic              cap_valid;
    logic [POSM_W-1:0] cap;
    logic [POSM_W-1:0] last;
    logic [POSM_W-1:0] first;
  } ppk_track_span_t;

  localparam int unsigned SPAN_W = $bits(ppk_track_span_t);
  localparam int unsigned BODY_W = SPANS * SPAN_W;

  // Entry key and the outgoing link's parameters
  typedef struct packed {
    logic [GAP_W-1:0]     gap_min;
    logic [MERGE_W-1:0]   merge_width;
    logic                 class_en;
    logic [CLASS_W-1:0]   class_id;
    logic [HORIZON_W-1:0] horizon;
    ppk_form_e            form;
    logic [COMP_W-1:0]    comp;
    logic [RULE_W-1:0]    rule;
  } ppk_track_key_t;

  typedef struct packed {
    logic              valid;
    logic [TAG_W-1:0]  tag;
    ppk_track_key_t    key;
    logic [POSM_W-1:0] newest;
    logic [BODY_W-1:0] body;
  } ppk_track_entry_t;

  // Entry as a context beat holds it, from bit 0
  typedef struct packed {
    ppk_track_key_t    key;
    logic [POSM_W-1:0] newest;
    logic [BODY_W-1:0] body;
  } ppk_track_saved_t;

  // Insert of one end into an entry, from the update stage; the end itself is the group's
  typedef struct packed {
    logic              alloc;
    ppk_track_key_t    key;
    logic              cap_valid;
    logic [POSM_W-1:0] cap;
  } ppk_track_insert_t;

  // Oldest failing byte after an entry's newest end, as an age from the applied position
  typedef struct packed {
    logic       valid;
    logic [6:0] age;
  } ppk_track_lazy_t;

  // Positions processed in one cycle
  typedef struct packed {
    logic                           valid;
    logic [2:0]                     delta;
    logic [CLASSES-1:0]             fail_any;
    logic [CLASSES-1:0][POSM_W-1:0] fail_first;
  } ppk_track_advance_t;

  // One event in the test stage
  typedef struct packed {
    logic                      valid;
    logic [RULE_W-1:0]         rule;
    logic [COMP_W-1:0]         comp;
    logic                      last;
    ppk_track_key_t            out_key;
    ppk_form_e                 form_in;
    logic [GAP_W-1:0]          gap_min;
    logic [GAP_W-1:0]          gap_max;
    logic                      class_en;
    logic [CLASS_W-1:0]        class_id;
    logic [POSM_W-1:0]         end_pos;
    logic [2:0]                start_ok;
    logic [2:0][LIT_LEN_W-1:0] start_back;
  } ppk_track_slot_t;

  // Subtract two positions with log-depth carries. Synthesis maps a plain subtraction here as
  // a ripple carry, which is too slow for the cap searches that start from the applied position.
  function automatic logic [POSM_W-1:0] pos_diff(input logic [POSM_W-1:0] minuend,
                                                 input logic [POSM_W-1:0] subtrahend);
    logic [POSM_W-1:0] propagate;
    logic [POSM_W-1:0] generate_row;
    logic [POSM_W-1:0] group_propagate;
    logic [POSM_W-1:0] group_generate;
    logic [POSM_W-1:0] carry;
    propagate = minuend ^ ~subtrahend;
    generate_row = minuend & ~subtrahend;

    // Take the carry in of one at bit 0
    group_generate = generate_row;
    group_generate[0] = generate_row[0] | propagate[0];
    group_propagate = propagate;
    for (int distance = 1; distance < POSM_W; distance = distance * 2) begin
      for (int index = POSM_W - 1; index >= distance; index--) begin
        group_generate[index] = group_generate[index] |
            (group_propagate[index] & group_generate[index-distance]);
        group_propagate[index] = group_propagate[index] & group_propagate[index-distance];
      end
    end
    carry = {group_generate[POSM_W-2:0], 1'b1};
    return propagate ^ carry;
  endfunction

  // A run of ends that can serve a start at distance start_age, gaps between the bounds
  function automatic logic span_hit(input ppk_track_span_t span, input logic [POSM_W-1:0] cur_pos,
                                    input logic [POSM_W-1:0] start_age,
                                    input logic [POSM_W-1:0] near_age,
                                    input logic [POSM_W-1:0] far_age);
    logic [POSM_W-1:0] first_age;
    logic [POSM_W-1:0] last_age;
    logic [POSM_W-1:0] cap_age;
    first_age = cur_pos - span.first;
    last_age  = cur_pos - span.last;
    cap_age   = cur_pos - span.cap;
    return span.valid && (near_age <= first_age) && (far_age >= last_age) &&
        (!span.cap_valid || (start_age >= cap_age));
  endfunction

  // Find a run that no longer counts at a new end whatever its cap: it holds no end, or its
  // last end is more than the horizon old
  // Only the horizon is read from the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic span_past(input ppk_track_span_t run, input logic [POSM_W-1:0] end_pos,
                                     input ppk_track_key_t key);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [POSM_W-1:0] last_age;
    last_age = pos_diff(end_pos, run.last);
    return !run.valid || (last_age > POSM_W'(key.horizon));
  endfunction

  // Find whether a cap clips a run to nothing at a new end, from the cap's age at the end and
  // its distance from the run's first end: a failing byte at or before the end clips the run
  // once its first allowed start lies after the cap, or once its latest allowed start lies the
  // longest match of the next component or more before the end. A cap after the end has a
  // negative age and clips nothing yet. The key gives the longest match as the horizon less
  // the gap maximum.
  // Only the link's gap fields are read from the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cap_clips(input logic cap_valid, input logic [POSM_W-1:0] cap_age,
                                     input logic [POSM_W-1:0] cap_span,
                                     input ppk_track_key_t key);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [POSM_W-1:0] longest;
    logic              cap_before;
    longest = POSM_W'(key.horizon) - POSM_W'(key.gap_min) - POSM_W'(key.merge_width);
    cap_before = cap_valid && !cap_age[POSM_W-1];
    return cap_before && ((cap_span <= POSM_W'(key.gap_min)) || (cap_age >= longest));
  endfunction

  // Find a run that no longer counts at a new end, with its own cap
  function automatic logic span_gone(input ppk_track_span_t run, input logic [POSM_W-1:0] end_pos,
                                     input ppk_track_key_t key);
    return span_past(run, end_pos, key) ||
        cap_clips(run.cap_valid, pos_diff(end_pos, run.cap), pos_diff(run.cap, run.first), key);
  endfunction

  function automatic logic [SPANS-1:0] spans_gone(input logic [BODY_W-1:0] body,
                                                  input logic [POSM_W-1:0] end_pos,
                                                  input ppk_track_key_t key);
    ppk_track_span_t [SPANS-1:0] span;
    logic            [SPANS-1:0] gone;
    span = body;
    for (int index = 0; index < SPANS; index++) begin
      gone[index] = span_gone(span[index], end_pos, key);
    end
    return gone;
  endfunction

  // Find the oldest failing byte after the newest end, as its age from the given position
  function automatic ppk_track_lazy_t lazy_cap_age(input logic [CAP_AGES-1:0] fail_row,
                                                   input logic [POSM_W-1:0] cur_pos,
                                                   input logic [POSM_W-1:0] newest);
    ppk_track_lazy_t             lazy;
    logic            [POSM_W-1:0] newest_age;
    logic            [CAP_AGES-1:0] after;
    logic            [     127:0] found;
    logic            [127:0][6:0] oldest;
    newest_age = pos_diff(cur_pos, newest);
    for (int age = 0; age < CAP_AGES; age++) begin
      after[age] = fail_row[age] && (POSM_W'(age) < newest_age);
    end

    // Find the highest age in log steps
    found = 128'(after);
    for (int age = 0; age < 128; age++) begin
      oldest[age] = 7'(age);
    end
    for (int width = 64; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        oldest[index] = found[2*index+1] ? oldest[2*index+1] : oldest[2*index];
        found[index]  = found[2*index+1] || found[2*index];
      end
    end

    lazy.valid = found[0];
    lazy.age = oldest[0];
    return lazy;
  endfunction

  // Cap the open runs at the oldest failing byte after the newest end, which every open run
  // shares because a write caps every run up to its own position
  function automatic logic [BODY_W-1:0] lazy_caps(input logic [BODY_W-1:0] body,
                                                  input logic class_en,
                                                  input logic [CAP_AGES-1:0] fail_row,
                                                  input logic [POSM_W-1:0] cur_pos,
                                                  input logic [POSM_W-1:0] newest);
    ppk_track_span_t [SPANS-1:0] span;
    ppk_track_span_t             run;
    ppk_track_lazy_t             lazy;
    span = body;
    lazy = lazy_cap_age(fail_row, cur_pos, newest);
    for (int index = 0; index < SPANS; index++) begin
      run = span[index];
      if (class_en && lazy.valid && run.valid && !run.cap_valid) begin
        run.cap_valid = 1'b1;
        run.cap = pos_diff(cur_pos, POSM_W'(lazy.age));
      end
      span[index] = run;
    end
    return BODY_W'(span);
  endfunction

  // Place a bitmap kept from its newest end at ages from the given position
  function automatic logic [BITMAP_W-1:0] align_bitmap(input logic [BITMAP_W-1:0] bitmap,
                                                       input logic [POSM_W-1:0] cur_pos,
                                                       input logic [POSM_W-1:0] newest);
    logic [POSM_W-1:0] shift;
    shift = cur_pos - newest;
    return (shift >= POSM_W'(BITMAP_W)) ? '0 : (bitmap << shift);
  endfunction

  // Move a restored bitmap, kept from the saved position, to its newest end, its lowest bit
  function automatic logic [BITMAP_W-1:0] anchor_bitmap(input logic [BITMAP_W-1:0] bitmap);
    logic [127:0]      found;
    logic [127:0][6:0] lowest;
    found = 128'(bitmap);
    for (int age = 0; age < 128; age++) begin
      lowest[age] = 7'(age);
    end
    for (int width = 64; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        lowest[index] = found[2*index] ? lowest[2*index] : lowest[2*index+1];
        found[index]  = found[2*index+1] || found[2*index];
      end
    end
    return bitmap >> lowest[0];
  endfunction

  // Link-out fields of the record
  // Only the outgoing half of the record is read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ppk_track_key_t track_key(input ppk_comp_rec_t rec);
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_track_key_t key;
    key.rule = rec.rule;
    key.comp = rec.comp;
    key.form = rec.form_out;
    key.horizon = rec.horizon_out;
    key.class_id = rec.class_out;
    key.class_en = rec.class_en_out;
    key.merge_width = rec.gap_span_out;
    key.gap_min = rec.gap_min_out;
    return key;
  endfunction

endpackage
