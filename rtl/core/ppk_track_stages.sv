// Tracker group stages

module ppk_track_stages
  import ppk_pkg::*;
  import ppk_track_pkg::*;
#(
    parameter  int unsigned MATCH_DEPTH = 24,
    localparam int unsigned MATCH_CNT_W = $clog2(MATCH_DEPTH + 1)
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,

    // Issued group and job state
    input  logic                                                         issue,
    input  ppk_event_t         [EVENTS_PER_CYCLE-1:0]                    head_event,
    input  logic               [EVENTS_PER_CYCLE-1:0]                    group_mask,
    input  logic               [TAG_W-1:0]                               cur_tag,
    // Positions are compared modulo 2^14, and the advance's delta is the entries' business. The
    // next position is the scheduler's, which the next cycle applies.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [POS_W-1:0]                               track_pos,
    input  logic               [POS_W-1:0]                               next_pos,
    input  ppk_track_advance_t                                           applied_advance,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [CLASSES-1:0][HIST_W-1:0]                 hist,

    // Entries and free candidates
    input  ppk_track_entry_t   [TRACK_ENTRIES-1:0]                       entries,
    input  logic               [TRACK_ENTRIES-1:0]                       entry_valid,
    input  logic               [EVENTS_PER_CYCLE-1:0]                    cand_valid,
    input  logic               [EVENTS_PER_CYCLE-1:0][TRACK_ENTRIES-1:0] cand_row,
    input  logic               [ENTRY_CNT_W-1:0]                         held_count,
    input  logic                                                         load_valid,
    input  logic               [TRACK_ENTRIES-1:0]                       load_cand_row,

    // Groups in flight
    output logic                                                         group_b,
    output logic                                                         group_c,
    output logic                                                         group_d,
    output logic               [MATCH_CNT_W-1:0]                         last_b,
    output logic               [MATCH_CNT_W-1:0]                         last_c,
    output logic               [MATCH_CNT_W-1:0]                         last_d,
    output ppk_track_slot_t    [EVENTS_PER_CYCLE-1:0]                    slot_d,

    // Stage D results
    output logic               [EVENTS_PER_CYCLE-1:0]                    want_match,
    output logic               [EVENTS_PER_CYCLE-1:0][AGE_W-1:0]         end_age,
    output logic                                                         alloc_denied,
    output logic                                                         entry_room,
    output logic               [ENTRY_CNT_W+1:0]                         held_used,
    output ppk_track_insert_t  [EVENTS_PER_CYCLE-1:0]                    insert,
    output logic               [TRACK_ENTRIES-1:0][EVENTS_PER_CYCLE-1:0] entry_insert_hit,
    output logic               [EVENTS_PER_CYCLE-1:0]                    write_alloc,
    output logic               [EVENTS_PER_CYCLE-1:0][POSM_W-1:0]        write_newest,
    output logic               [EVENTS_PER_CYCLE-1:0][BODY_W-1:0]        write_body,
    output logic                                                         retrigger,
    output logic                                                         overflow,
    output logic               [TRACK_ENTRIES-1:0]                       entry_load
);

  localparam int unsigned EVENTS = EVENTS_PER_CYCLE;

  // --------------------------------------------------------------------------
  // Pipeline

  ppk_track_slot_t    [       EVENTS-1:0]                                slot_a;
  logic               [  MATCH_CNT_W-1:0]                                last_a;
  ppk_track_slot_t    [       EVENTS-1:0]                                slot_b_q;
  logic                                                                  group_b_q;
  logic               [  MATCH_CNT_W-1:0]                                last_b_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             look_hit_a;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_a;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             look_hit_b_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_b_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             look_hit_b;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_b;
  ppk_track_entry_t   [       EVENTS-1:0]                                look_entry;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] start_age_b;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] near_age_b;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] far_age_b;
  logic               [       EVENTS-1:0][     CAP_AGES-1:0]             hist_in_b;
  ppk_track_slot_t    [       EVENTS-1:0]                                slot_c_q;
  logic                                                                  group_c_q;
  logic               [  MATCH_CNT_W-1:0]                                last_c_q;
  ppk_track_entry_t   [       EVENTS-1:0]                                entry_c_q;
  logic               [       POSM_W-1:0]                                pos_c_q;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] start_age_c_q;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] near_age_c_q;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] far_age_c_q;
  logic               [       EVENTS-1:0][     CAP_AGES-1:0]             hist_in_c_q;
  logic               [       EVENTS-1:0][      CLASSES-1:0]             out_class_b;
  logic               [       EVENTS-1:0][      CLASSES-1:0]             out_class_c_q;
  logic               [       POSM_W-1:0]                                cap_pos_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_c_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_c;
  logic               [       EVENTS-1:0][     FORWARDS-1:0]             forward_valid;
  logic               [       EVENTS-1:0][     FORWARDS-1:0][ AGE_W-1:0] forward_age;
  logic               [       EVENTS-1:0]                                satisfied;
  ppk_track_slot_t    [       EVENTS-1:0]                                slot_d_q;
  logic                                                                  group_d_q;
  logic               [  MATCH_CNT_W-1:0]                                last_d_q;
  logic               [       EVENTS-1:0]                                satisfied_d_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_d_q;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             place_hit_d;
  logic               [       EVENTS-1:0][       EVENTS-1:0]             same_key_c;
  logic               [       EVENTS-1:0][       EVENTS-1:0]             same_key_d_q;
  logic               [TRACK_ENTRIES-1:0][       EVENTS-1:0]             entry_alloc;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             alloc_row;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             alloc_row_q;
  logic               [       EVENTS-1:0]                                place_found;
  logic               [       EVENTS-1:0]                                cap_valid;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             cap;
  logic               [       EVENTS-1:0]                                want_insert;
  logic               [       EVENTS-1:0]                                want_alloc;
  logic               [       EVENTS-1:0]                                alloc_ok;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             alloc_pick;
  logic               [       EVENTS-1:0]                                alloc_made_q;
  logic               [       EVENTS-1:0][RULE_W+COMP_W-1:0]             alloc_key_q;
  logic               [       EVENTS-1:0]                                forward_valid_q;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             forward_end_q;
  logic               [       EVENTS-1:0][       EVENTS-1:0]             same_key_b;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             place_newest_b;
  logic               [       EVENTS-1:0][       BODY_W-1:0]             place_body_b;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             place_newest_c_q;
  logic               [       EVENTS-1:0][       BODY_W-1:0]             place_body_c_q;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             place_newest_c;
  logic               [       EVENTS-1:0][       BODY_W-1:0]             place_body_c;
  logic               [       EVENTS-1:0]                                cap_valid_c;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             cap_c;
  logic               [       EVENTS-1:0]                                cap_valid_d_q;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             cap_d_q;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             place_newest_d_q;
  logic               [       EVENTS-1:0][       BODY_W-1:0]             place_body_d_q;
  logic               [       EVENTS-1:0]                                write_d;
  logic               [       POSM_W-1:0]                                group_end_c;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             group_end_d_q;
  logic               [       POSM_W-1:0]                                group_age_end_d_q;
  logic               [       EVENTS-1:0][        SPANS-1:0]             place_gone_c;
  logic               [       EVENTS-1:0][        SPANS-1:0]             place_gone_d_q;
  logic               [       EVENTS-1:0][        SPANS-1:0]             write_gone;
  logic               [        AGE_W-1:0]                                group_age_d;
  logic               [       EVENTS-1:0]                                slot_retrigger;
  logic               [       EVENTS-1:0]                                slot_overflow;
  logic               [       EVENTS-1:0]                                alloc_room;

  // Point a one-hot at an entry allocated last cycle under the key
  function automatic logic [TRACK_ENTRIES-1:0] take_alloc(
      input logic [TRACK_ENTRIES-1:0] row, input logic [RULE_W+COMP_W-1:0] key,
      input logic [EVENTS-1:0] made, input logic [EVENTS-1:0][RULE_W+COMP_W-1:0] made_key,
      input logic [EVENTS-1:0][TRACK_ENTRIES-1:0] made_row);
    logic [TRACK_ENTRIES-1:0] result;
    result = row;
    for (int other = 0; other < EVENTS; other++) begin
      if (made[other] && (made_key[other] == key)) begin
        result = made_row[other];
      end
    end
    return result;
  endfunction

  // Select a class's history or position by a one-hot
  function automatic logic [HIST_W-1:0] pick_row(input logic [CLASSES-1:0][HIST_W-1:0] rows,
                                                 input logic [CLASSES-1:0] pick);
    logic [HIST_W-1:0] result;
    result = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (pick[class_index]) begin
        result = result | rows[class_index];
      end
    end
    return result;
  endfunction

  function automatic logic [POSM_W-1:0] pick_pos(input logic [CLASSES-1:0][POSM_W-1:0] rows,
                                                 input logic [CLASSES-1:0] pick);
    logic [POSM_W-1:0] result;
    result = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (pick[class_index]) begin
        result = result | rows[class_index];
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Stage A: decode the group and look up both keys of each event

  always_comb begin
    logic            [POS_W:0]                start_pos;
    logic                                     end_ok;
    // The event's own tag is checked at the group
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_event_t                               item;
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_comp_rec_t                            rec;
    ppk_track_slot_t                          one;
    logic            [    2:0][LIT_LEN_W-1:0] start_back;
    logic            [    2:0]                start_ok;
    logic            [    2:0]                len_mask;
    for (int slot = 0; slot < EVENTS; slot++) begin
      item = head_event[slot];
      rec = item.rec;
      len_mask = item.len_mask;
      one = '0;
      one.valid = issue && group_mask[slot];
      one.rule = rec.rule;
      one.comp = rec.comp;
      one.last = rec.last;
      one.out_key = track_key(rec);
      one.form_in = rec.form_in;
      one.gap_min = rec.gap_min_in;
      one.gap_max = rec.gap_max_in;
      one.class_en = rec.class_en_in;
      one.class_id = rec.class_in;
      one.end_pos = POSM_W'(item.end_pos);
      end_ok = (rec.end_limit == '0) || (item.end_pos < POS_W'(rec.end_limit));
      start_back[0] = item.lit_len - LIT_LEN_W'(2);
      start_back[1] = item.lit_len - LIT_LEN_W'(1);
      start_back[2] = item.lit_len;
      for (int start = 0; start < 3; start++) begin
        start_pos = {1'b0, item.end_pos} - (POS_W + 1)'(start_back[start]);
        start_ok[start] = len_mask[start] && end_ok && !start_pos[POS_W] &&
            (start_pos[POS_W-1:0] >= POS_W'(rec.offset_start)) &&
            ((start != 0) || (item.lit_len >= LIT_LEN_W'(2))) && (item.lit_len != '0);
      end
      one.start_back = start_back;
      one.start_ok   = start_ok;
      slot_a[slot]   = one;
    end
  end

  // Match the current flow's entries on the previous and own component
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t                      one;
    /* verilator lint_on UNUSEDSIGNAL */
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_entry_t                     held;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                                 same_rule;
    logic             [TRACK_ENTRIES-1:0] look_row;
    logic             [TRACK_ENTRIES-1:0] place_row;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_a[slot];
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        held = entries[index];
        same_rule = held.valid && (held.tag == cur_tag) && (held.key.rule == one.rule);
        look_row[index] = same_rule && (held.key.comp == one.comp - COMP_W'(1)) && (one.comp != '0);
        place_row[index] = same_rule && (held.key.comp == one.comp);
      end
      look_hit_a[slot]  = look_row;
      place_hit_a[slot] = place_row;
    end
  end

  // Count the group's last components, the matches it may push
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    last_a = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_a[slot];
      last_a = last_a + MATCH_CNT_W'(one.valid && one.last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_b_q <= 1'b0;
      last_b_q  <= '0;
      slot_b_q  <= '0;
    end else begin
      group_b_q <= issue;
      last_b_q  <= last_a;
      if (issue || group_b_q) begin
        slot_b_q <= slot_a;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      look_hit_b_q  <= look_hit_a;
      place_hit_b_q <= place_hit_a;
    end
  end

  // ==========================================================================
  // Stage B: read the link-in entry, with the position and history of this cycle

  // Drop entries freed since the lookup and add those allocated last cycle
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_b_q[slot];
      look_hit_b[slot] = '0;
      if (one.comp != '0) begin
        look_hit_b[slot] = take_alloc(
          look_hit_b_q[slot] & entry_valid,
          {
            one.rule, one.comp - COMP_W'(1)
          },
          alloc_made_q,
          alloc_key_q,
          alloc_row_q
        );
      end
      place_hit_b[slot] = take_alloc(
        place_hit_b_q[slot] & entry_valid,
        {
          one.rule, one.comp
        },
        alloc_made_q,
        alloc_key_q,
        alloc_row_q
      );
    end
  end

  // Compare keys with the group now in stage D, whose writes land after this read
  always_comb begin
    // Whole-record copies, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    ppk_track_slot_t other;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [EVENTS-1:0] match_row;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_b_q[slot];
      for (int source = 0; source < EVENTS; source++) begin
        other = slot_d_q[source];
        match_row[source] = {one.rule, one.comp} == {other.rule, other.comp};
      end
      same_key_b[slot] = match_row;
    end
  end

  // Read both entries as stored, and take the write of the group in stage D for the own
  // component; stage C brings them up to date
  always_comb begin
    logic [TRACK_ENTRIES-1:0] look_row;
    logic [TRACK_ENTRIES-1:0] place_row;
    logic [       EVENTS-1:0] match_row;
    ppk_track_entry_t         held;
    for (int slot = 0; slot < EVENTS; slot++) begin
      look_row = look_hit_b[slot];
      held = '0;
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        if (look_row[index]) begin
          held.valid = 1'b1;
          held.newest = held.newest | entries[index].newest;
          held.body = held.body | entries[index].body;
        end
      end
      look_entry[slot] = held;

      place_row = place_hit_b[slot];
      match_row = same_key_b[slot];
      place_newest_b[slot] = '0;
      place_body_b[slot] = '0;
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        if (place_row[index]) begin
          place_newest_b[slot] = place_newest_b[slot] | entries[index].newest;
          place_body_b[slot] = place_body_b[slot] | entries[index].body;
        end
      end
      for (int source = 0; source < EVENTS; source++) begin
        if (write_d[source] && match_row[source]) begin
          place_newest_b[slot] = write_newest[source];
          place_body_b[slot] = write_body[source];
        end
      end
    end
  end

  // Place each start's window of usable ends, as distances from the applied position
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    logic [HIST_W-1:0] row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [POSM_W-1:0] event_age;
    logic [STARTS-1:0][POSM_W-1:0] start_row;
    logic [STARTS-1:0][POSM_W-1:0] near_row;
    logic [STARTS-1:0][POSM_W-1:0] far_row;
    logic [STARTS-1:0][LIT_LEN_W-1:0] back;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_b_q[slot];
      back = one.start_back;
      event_age = POSM_W'(track_pos) - one.end_pos;
      for (int start = 0; start < STARTS; start++) begin
        start_row[start] = event_age + POSM_W'(back[start]);
        near_row[start]  = start_row[start] + POSM_W'(1) + POSM_W'(one.gap_min);
        far_row[start]   = start_row[start] + POSM_W'(1) + POSM_W'(one.gap_max);
      end
      start_age_b[slot] = start_row;
      near_age_b[slot] = near_row;
      far_age_b[slot] = far_row;
      row = hist[one.class_id];
      hist_in_b[slot] = row[CAP_AGES-1:0];
    end
  end

  // Decode the link-out class for stage C, whose cap search starts at the history select
  always_comb begin
    // Whole-record copy, so only the class is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_b_q[slot];
      out_class_b[slot] = CLASSES'(1) << one.out_key.class_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_c_q <= 1'b0;
      last_c_q  <= '0;
    end else begin
      group_c_q <= group_b_q;
      last_c_q  <= last_b_q;
    end
  end

  always_ff @(posedge clk) begin
    if (group_b_q) begin
      slot_c_q <= slot_b_q;
      entry_c_q <= look_entry;
      pos_c_q <= POSM_W'(track_pos);
      start_age_c_q <= start_age_b;
      near_age_c_q <= near_age_b;
      far_age_c_q <= far_age_b;
      hist_in_c_q <= hist_in_b;
      out_class_c_q <= out_class_b;
      place_hit_c_q <= place_hit_b;
      place_newest_c_q <= place_newest_b;
      place_body_c_q <= place_body_b;
    end
  end

  // Keep a copy of the applied position for the cap searches of stage C, away from the
  // position's own load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_pos_q <= '0;
    end else begin
      cap_pos_q <= POSM_W'(next_pos);
    end
  end

  // ==========================================================================
  // Stage C: test the link, with the inserts that the snapshot does not hold yet

  // Take the group in stage D now and the one in stage D last cycle
  always_comb begin
    // Whole-record copies, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    ppk_track_slot_t other;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RULE_W+COMP_W-1:0] look_key;
    logic [FORWARDS-1:0] valid_row;
    logic [FORWARDS-1:0][AGE_W-1:0] age_row;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_c_q[slot];
      look_key = {one.rule, one.comp - COMP_W'(1)};
      for (int source = 0; source < EVENTS; source++) begin
        other = slot_d_q[source];
        valid_row[source] = group_d_q && satisfied_d_q[source] && !other.last &&
            (one.comp != '0) && ({other.rule, other.comp} == look_key);
        age_row[source] = AGE_W'(pos_c_q - other.end_pos);
        valid_row[EVENTS+source] = forward_valid_q[source] && (one.comp != '0) &&
            (alloc_key_q[source] == look_key);
        age_row[EVENTS+source] = AGE_W'(pos_c_q - forward_end_q[source]);
      end
      forward_valid[slot] = valid_row;
      forward_age[slot] = age_row;
      place_hit_c[slot] = take_alloc(place_hit_c_q[slot], {one.rule, one.comp}, alloc_made_q,
                                     alloc_key_q, alloc_row_q);
    end
  end

  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_link
    ppk_track_link u_link (
        .slot         (slot_c_q[slot]),
        .entry        (entry_c_q[slot]),
        .cur_pos      (pos_c_q),
        .start_age    (start_age_c_q[slot]),
        .near_age     (near_age_c_q[slot]),
        .far_age      (far_age_c_q[slot]),
        .class_in_fail(hist_in_c_q[slot]),
        .forward_valid(forward_valid[slot]),
        .forward_age  (forward_age[slot]),
        .satisfied    (satisfied[slot])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_d_q <= 1'b0;
      last_d_q  <= '0;
    end else begin
      group_d_q <= group_c_q;
      last_d_q  <= last_c_q;
    end
  end

  // Compare keys with the group now in stage D, whose allocations stage D will take over
  always_comb begin
    // Whole-record copies, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    ppk_track_slot_t other;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [EVENTS-1:0] match_row;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_c_q[slot];
      for (int source = 0; source < EVENTS; source++) begin
        other = slot_d_q[source];
        match_row[source] = {one.rule, one.comp} == {other.rule, other.comp};
      end
      same_key_c[slot] = match_row;
    end
  end

  // Bring the own component's entry up to date at this position and this cycle's advance, or
  // take it from the group in stage D when that group writes the same key in this cycle,
  // either into the entry or as a new one. That write is up to date already. Mark the runs
  // that no longer count at the group's end, so stage D only selects; a write taken over
  // brings its own marks for this group's end.
  always_comb begin
    // Whole-record copies, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t                      one;
    logic            [HIST_W-1:0]         row;
    ppk_track_key_t                       key;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            [       EVENTS-1:0]  match_row;
    logic            [      CLASSES-1:0]  class_pick;
    logic                                 fail_valid;
    logic            [       POSM_W-1:0]  fail_pos;
    ppk_track_lazy_t                      lazy;
    logic                                 lazy_valid;
    logic            [       POSM_W-1:0]  group_age;
    logic            [       POSM_W-1:0]  first_age;
    logic                                 open;
    logic                                 clipped;
    logic            [        SPANS-1:0]  gone;
    ppk_track_span_t [        SPANS-1:0]  span;
    ppk_track_span_t                      run;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_c_q[slot];
      key = one.out_key;
      class_pick = out_class_c_q[slot];
      row = pick_row(hist, class_pick);
      match_row = same_key_c[slot];
      fail_valid = applied_advance.valid && key.class_en &&
          ((applied_advance.fail_any & class_pick) != '0);
      fail_pos = pick_pos(applied_advance.fail_first, class_pick);
      place_newest_c[slot] = place_newest_c_q[slot];
      place_body_c[slot] = place_body_c_q[slot];
      place_gone_c[slot] = '0;
      span = '0;
      run = '0;
      lazy = '0;
      lazy_valid = 1'b0;
      group_age = '0;
      first_age = '0;
      open = 1'b0;
      clipped = 1'b0;
      gone = '0;
      if (key.form != FORM_BITMAP) begin
        span = place_body_c_q[slot];
        lazy = lazy_cap_age(row[CAP_AGES-1:0], cap_pos_q, place_newest_c_q[slot]);
        lazy_valid = key.class_en && lazy.valid;
        group_age = pos_diff(cap_pos_q, one.end_pos);
        for (int index = 0; index < SPANS; index++) begin
          run = span[index];
          open = run.valid && !run.cap_valid;

          // Test a lazy cap by its age, which arrives late, against ages taken from the
          // position beforehand, so that the cap's own position stays off the marks' path
          first_age = pos_diff(cap_pos_q, run.first);
          clipped = cap_clips(run.cap_valid, pos_diff(one.end_pos, run.cap),
                              pos_diff(run.cap, run.first), key);
          if (open && lazy_valid) begin
            clipped = cap_clips(1'b1, pos_diff(POSM_W'(lazy.age), group_age),
                                pos_diff(first_age, POSM_W'(lazy.age)), key);
          end else if (open && fail_valid) begin
            clipped = cap_clips(1'b1, pos_diff(one.end_pos, fail_pos),
                                pos_diff(fail_pos, run.first), key);
          end
          gone[index] = span_past(run, one.end_pos, key) || clipped;

          // Cap the open runs, first from the history and then from this cycle's advance
          if (open && lazy_valid) begin
            run.cap_valid = 1'b1;
            run.cap = pos_diff(cap_pos_q, POSM_W'(lazy.age));
          end else if (open && fail_valid) begin
            run.cap_valid = 1'b1;
            run.cap = fail_pos;
          end
          span[index] = run;
        end
        place_body_c[slot] = BODY_W'(span);
        place_gone_c[slot] = gone;
      end
      for (int source = 0; source < EVENTS; source++) begin
        if (write_d[source] && match_row[source]) begin
          place_newest_c[slot] = write_newest[source];
          place_body_c[slot] = write_body[source];
          place_gone_c[slot] = write_gone[source];
        end
      end
    end
  end

  // Find the first failing byte of the outgoing link after each end, up to this position and
  // then in this cycle's advance, so that stage D adds only its own advance
  always_comb begin
    // Whole-record copies, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    logic [HIST_W-1:0] row;
    ppk_track_key_t key;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [AGE_W-1:0] age_c;
    logic [CLASSES-1:0] class_pick;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_c_q[slot];
      key = one.out_key;
      class_pick = out_class_c_q[slot];
      row = pick_row(hist, class_pick);
      age_c = AGE_W'(pos_diff(cap_pos_q, one.end_pos));
      cap_valid_c[slot] = 1'b0;
      cap_c[slot] = '0;
      for (int age = 0; age < (1 << AGE_W); age++) begin
        if ((AGE_W'(age) < age_c) && key.class_en && row[age]) begin
          cap_valid_c[slot] = 1'b1;
          cap_c[slot] = cap_pos_q - POSM_W'(age);
        end
      end
      if (!cap_valid_c[slot] && applied_advance.valid && key.class_en &&
          ((applied_advance.fail_any & class_pick) != '0)) begin
        cap_valid_c[slot] = 1'b1;
        cap_c[slot] = pick_pos(applied_advance.fail_first, class_pick);
      end
    end
  end

  // Take the group's end, which all its events share, one copy for each update
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    group_end_c = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_c_q[slot];
      if (one.valid) begin
        group_end_c = group_end_c | one.end_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_c_q) begin
      slot_d_q <= slot_c_q;
      satisfied_d_q <= satisfied;
      place_hit_d_q <= place_hit_c;
      same_key_d_q <= same_key_c;
      place_newest_d_q <= place_newest_c;
      place_body_d_q <= place_body_c;
      place_gone_d_q <= place_gone_c;
      cap_valid_d_q <= cap_valid_c;
      cap_d_q <= cap_c;
      group_end_d_q <= {EVENTS{group_end_c}};
      group_age_end_d_q <= group_end_c;
    end
  end

  // ==========================================================================
  // Stage D: match, allocate and insert

  // Drop entries freed since stage B and add those allocated last cycle, whose keys stage C
  // compared already
  always_comb begin
    logic [TRACK_ENTRIES-1:0] place_row;
    logic [       EVENTS-1:0] match_row;
    for (int slot = 0; slot < EVENTS; slot++) begin
      place_row = place_hit_d_q[slot] & entry_valid;
      place_found[slot] = (place_row != '0);
      match_row = same_key_d_q[slot];
      for (int other = 0; other < EVENTS; other++) begin
        if (alloc_made_q[other] && match_row[other]) begin
          place_row = alloc_row_q[other];
          place_found[slot] = 1'b1;
        end
      end
      place_hit_d[slot] = place_row;
    end
  end

  // Take the age of the group's end
  always_comb begin
    group_age_d = AGE_W'(POSM_W'(track_pos) - group_age_end_d_q);
    for (int slot = 0; slot < EVENTS; slot++) begin
      end_age[slot] = group_age_d;
    end
  end

  // Add this cycle's advance to the first failing byte after each end
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CLASSES-1:0] fail_any;
    logic [CLASSES-1:0][POSM_W-1:0] fail_first;
    fail_any   = applied_advance.fail_any;
    fail_first = applied_advance.fail_first;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d_q[slot];
      cap_valid[slot] = cap_valid_d_q[slot];
      cap[slot] = cap_d_q[slot];
      if (!cap_valid_d_q[slot] && applied_advance.valid && one.out_key.class_en &&
          fail_any[one.out_key.class_id]) begin
        cap_valid[slot] = 1'b1;
        cap[slot] = fail_first[one.out_key.class_id];
      end
    end
  end

  // Leave the reserved entries to the next flow's restore. The held count misses the entries
  // allocated last cycle, and each slot's rank adds those allocated before it in this one.
  always_comb begin
    held_used = (ENTRY_CNT_W + 2)'(held_count);
    for (int slot = 0; slot < EVENTS; slot++) begin
      held_used = held_used + (ENTRY_CNT_W + 2)'(alloc_made_q[slot]);
    end
    for (int rank = 0; rank < EVENTS; rank++) begin
      alloc_room[rank] = (held_used + (ENTRY_CNT_W + 2)'(rank)) <
          (ENTRY_CNT_W + 2)'(USABLE_ENTRIES);
    end
  end

  // Find whether the events of the groups in flight that could allocate, and a whole new
  // group, fit in the usable entries
  always_comb begin
    // Whole-record copies, so only the valid and last flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t in_b;
    ppk_track_slot_t in_c;
    ppk_track_slot_t in_d;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ENTRY_CNT_W+1:0] used;
    used = (ENTRY_CNT_W + 2)'(held_count) + (ENTRY_CNT_W + 2)'(EVENTS);
    for (int slot = 0; slot < EVENTS; slot++) begin
      in_b = slot_b_q[slot];
      in_c = slot_c_q[slot];
      in_d = slot_d_q[slot];
      used = used + (ENTRY_CNT_W + 2)'(alloc_made_q[slot]) +
          (ENTRY_CNT_W + 2)'(group_b_q && in_b.valid && !in_b.last) +
          (ENTRY_CNT_W + 2)'(group_c_q && in_c.valid && !in_c.last) +
          (ENTRY_CNT_W + 2)'(group_d_q && in_d.valid && !in_d.last);
    end
    entry_room = (used <= (ENTRY_CNT_W + 2)'(USABLE_ENTRIES));
  end

  // Give new entries the free candidates in slot order
  always_comb begin
    int                rank;
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t   one;
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_track_insert_t request;
    rank = 0;
    alloc_denied = 1'b0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d_q[slot];
      want_match[slot] = group_d_q && satisfied_d_q[slot] && one.last;
      want_insert[slot] = group_d_q && satisfied_d_q[slot] && !one.last;
      want_alloc[slot] = want_insert[slot] && !place_found[slot];
      alloc_ok[slot] = 1'b0;
      alloc_pick[slot] = cand_row[rank[EVENT_W-1:0]];
      if (want_alloc[slot]) begin
        alloc_ok[slot] = cand_valid[rank[EVENT_W-1:0]] && alloc_room[rank[EVENT_W-1:0]];
        alloc_denied = alloc_denied || !alloc_ok[slot];
        rank = rank + 1;
      end
      request.alloc = want_alloc[slot];
      request.key = one.out_key;
      request.cap_valid = cap_valid[slot];
      request.cap = cap[slot];
      insert[slot] = request;
    end
  end

  // Update each entry written, on the copy brought up to date in stage C
  for (genvar slot = 0; slot < EVENTS; slot++) begin : g_update
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t   one;
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_track_key_t    key;
    logic              fail_valid;
    logic [POSM_W-1:0] fail_pos;

    // Select the link-out class of this cycle's advance
    always_comb begin
      logic [CLASSES-1:0]             fail_any;
      logic [CLASSES-1:0][POSM_W-1:0] fail_first;
      logic [CLASS_W-1:0]             class_id;
      one = slot_d_q[slot];
      key = one.out_key;
      class_id = key.class_id;
      fail_any = applied_advance.fail_any;
      fail_first = applied_advance.fail_first;
      fail_valid = applied_advance.valid && key.class_en && fail_any[class_id];
      fail_pos = fail_first[class_id];
    end

    ppk_track_update u_update (
        .key             (key),
        .alloc           (want_alloc[slot]),
        .stored_newest   (place_newest_d_q[slot]),
        .stored_body     (place_body_d_q[slot]),
        .stored_gone     (place_gone_d_q[slot]),
        .insert_end      (group_end_d_q[slot]),
        .insert_cap_valid(cap_valid[slot]),
        .insert_cap      (cap[slot]),
        .fail_valid      (fail_valid),
        .fail_pos        (fail_pos),
        .next_end        (group_end_c),
        .newest          (write_newest[slot]),
        .body            (write_body[slot]),
        .body_gone       (write_gone[slot]),
        .retrigger       (slot_retrigger[slot]),
        .overflow        (slot_overflow[slot])
    );

    assign write_d[slot] = want_insert[slot] && (!want_alloc[slot] || alloc_ok[slot]);
    assign write_alloc[slot] = want_alloc[slot];
  end

  assign retrigger = |(slot_retrigger & write_d);
  assign overflow = |(slot_overflow & write_d);

  // Aim each insert at its entry, and keep the allocations as one-hots for the next group
  always_comb begin
    logic [TRACK_ENTRIES-1:0] place_row;
    logic [TRACK_ENTRIES-1:0] alloc_pick_row;
    logic [       EVENTS-1:0] hit_row;
    logic [       EVENTS-1:0] new_row;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      for (int slot = 0; slot < EVENTS; slot++) begin
        place_row = place_hit_d[slot];
        alloc_pick_row = alloc_pick[slot];
        new_row[slot] = want_alloc[slot] && alloc_ok[slot] && alloc_pick_row[index];
        hit_row[slot] = want_insert[slot] && (want_alloc[slot] ? new_row[slot] : place_row[index]);
      end
      entry_insert_hit[index] = hit_row;
      entry_alloc[index] = new_row;
      entry_load[index] = load_valid && load_cand_row[index];
    end
  end

  always_comb begin
    logic [TRACK_ENTRIES-1:0] new_row;
    logic [       EVENTS-1:0] alloc_row_index;
    for (int slot = 0; slot < EVENTS; slot++) begin
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        alloc_row_index = entry_alloc[index];
        new_row[index] = alloc_row_index[slot];
      end
      alloc_row[slot] = new_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_made_q <= '0;
      alloc_row_q <= '0;
      forward_valid_q <= '0;
    end else begin
      alloc_made_q <= want_alloc & alloc_ok;
      alloc_row_q <= alloc_row;
      forward_valid_q <= want_insert;
    end
  end

  always_ff @(posedge clk) begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d_q[slot];
      alloc_key_q[slot]   <= {one.rule, one.comp};
      forward_end_q[slot] <= one.end_pos;
    end
  end

  assign group_b = group_b_q;
  assign group_c = group_c_q;
  assign group_d = group_d_q;
  assign last_b = last_b_q;
  assign last_c = last_c_q;
  assign last_d = last_d_q;
  assign slot_d = slot_d_q;

endmodule
