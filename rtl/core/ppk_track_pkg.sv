// Tracker definitions

package ppk_track_pkg;

  import ppk_pkg::*;

  // Table sizes
  localparam int unsigned SPANS = 4;
  localparam int unsigned POSM_W = 14;
  localparam int unsigned BITMAP_W = 72;
  localparam int unsigned HIST_W = 128;
  localparam int unsigned SAVE_HIST_W = 64;
  localparam int unsigned MERGE_W = 10;
  localparam int unsigned ENTRY_W = (TRACK_ENTRIES > 1) ? $clog2(TRACK_ENTRIES) : 1;
  localparam int unsigned ENTRY_CNT_W = $clog2(TRACK_ENTRIES + 1);
  localparam int unsigned EVENT_W = $clog2(EVENTS_PER_CYCLE);

  // Positions a class beat may run ahead of the oldest unprocessed event
  localparam int unsigned AHEAD = 3;

  // Starts of one event, inserts forwarded to the test stage, and the width of a recent age
  localparam int unsigned STARTS = 3;
  localparam int unsigned FORWARDS = 2 * EVENTS_PER_CYCLE;
  localparam int unsigned AGE_W = 4;

  // Largest distance from the oldest event in flight to the processed position
  localparam int unsigned SLACK = 8;

  // Largest end minus start of one substring (exact literal of 64 bytes)
  localparam int unsigned REACH = MAX_LIT_LEN - 1;

  // Entries kept free for the next flow's restore
  localparam int unsigned LOAD_RESERVE = (TRACK_ENTRIES >= 4 * CTX_MAX_ENTRIES) ?
      CTX_MAX_ENTRIES : TRACK_ENTRIES / 4;
  localparam int unsigned EVENT_RESERVE = LOAD_RESERVE + 2 * EVENTS_PER_CYCLE + 1;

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

  // Insert of one end into an entry, from the update stage; the end itself is the group's
  typedef struct packed {
    logic              alloc;
    ppk_track_key_t    key;
    logic              cap_valid;
    logic [POSM_W-1:0] cap;
  } ppk_track_insert_t;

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
    key.merge_width = MERGE_W'(rec.gap_span_out);
    return key;
  endfunction

endpackage
