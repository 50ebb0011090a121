// Tracker checker

module ppk_track_check
  import ppk_pkg::*;
  import ppk_track_pkg::*;
#(
    parameter int unsigned SAVE_SCAN_STEPS = 4
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            track_result_match_valid,
    input logic                                                            result_track_match_ready,
    input ppk_match_group_t                                                track_result_match,
    input logic                                                            match_push,
    input logic                                                            match_pop,
    input logic               [                 3:0]                       match_count_q,
    input logic                                                            track_lane_done_valid,
    input logic                                                            lane_track_done_ready,
    input logic                                                            job_active_q,
    input logic               [           TAG_W-1:0]                       cur_tag_q,
    input logic               [           POS_W-1:0]                       cur_base_q,
    input logic               [          MARK_W-1:0]                       cur_next_q,
    input ppk_track_advance_t                                              advance,
    input logic               [           POS_W-1:0]                       advance_pos,
    input logic               [          MARK_W-1:0]                       mark_limit,
    input ppk_track_entry_t   [   TRACK_ENTRIES-1:0]                       entries,
    input logic               [           POS_W-1:0]                       track_pos_q,
    input logic                                                            group_d_q,
    input ppk_track_slot_t    [EVENTS_PER_CYCLE-1:0]                       slot_d_q,
    input logic               [   TRACK_ENTRIES-1:0][EVENTS_PER_CYCLE-1:0] entry_insert_hit,
    input logic               [   TRACK_ENTRIES-1:0]                       entry_load,
    input ppk_track_insert_t  [EVENTS_PER_CYCLE-1:0]                       insert,
    input logic               [         CLASSES-1:0][HIST_W-1:0]           hist,
    input logic               [EVENTS_PER_CYCLE-1:0]                       want_insert,
    input logic               [EVENTS_PER_CYCLE-1:0]                       place_found,
    input logic               [EVENTS_PER_CYCLE-1:0][TRACK_ENTRIES-1:0]    place_hit_d,
    input logic               [EVENTS_PER_CYCLE-1:0][POSM_W-1:0]           place_newest_d_q,
    input logic               [EVENTS_PER_CYCLE-1:0][BODY_W-1:0]           place_body_d_q,
    input logic               [EVENTS_PER_CYCLE-1:0][SPANS-1:0]            place_gone_d_q,
    input logic               [EVENTS_PER_CYCLE-1:0][POSM_W-1:0]           group_end_d_q,
    input logic                                                            group_b_q,
    input ppk_track_slot_t    [EVENTS_PER_CYCLE-1:0]                       slot_b_q,
    input logic               [EVENTS_PER_CYCLE-1:0][TRACK_ENTRIES-1:0]    look_hit_b,
    input logic                                                            group_c_q,
    input ppk_track_slot_t    [EVENTS_PER_CYCLE-1:0]                       slot_c_q,
    input logic               [EVENTS_PER_CYCLE-1:0][CLASSES-1:0]          out_class_c_q,
    input logic               [ SAVE_SCAN_STEPS:0]                       save_scan_q,
    input logic               [          POSM_W-1:0]                       cap_pos_q,
    input logic               [          POSM_W-1:0]                       pos_c_q,
    input logic               [EVENTS_PER_CYCLE-1:0]                       forward_valid_q,
    input logic               [EVENTS_PER_CYCLE-1:0][POSM_W-1:0]           forward_end_q,
    input logic                                                            ctx_valid,
    input logic                                                            ctx_ready,
    input ppk_ctx_beat_t                                                   ctx_beat,
    input logic                                                            load_current,
    input logic                                                            load_drop,
    input logic               [   TRACK_ENTRIES-1:0]                       entry_held,
    input logic               [   TRACK_ENTRIES-1:0]                       next_entry_q,
    input logic                                                            load_held,
    input logic               [EVENTS_PER_CYCLE-1:0]                       want_alloc,
    input logic               [EVENTS_PER_CYCLE-1:0]                       alloc_ok,
    input logic                                                            before_held_q
);

  logic                                        seen_q;
  logic [        POS_W-1:0]                    last_end_q;
  logic                                        duplicate;
  logic                                        stale_end;
  logic                                        far_end;
  logic                                        stale_forward;
  logic                                        load_clash;
  logic                                        wrong_write;
  logic                                        double_write;
  logic [TRACK_ENTRIES-1:0]                    written;
  logic [TRACK_ENTRIES-1:0]                    written_q;
  logic [TRACK_ENTRIES-1:0][RULE_W+COMP_W-1:0] written_key;
  logic [TRACK_ENTRIES-1:0][RULE_W+COMP_W-1:0] written_key_q;
  logic [        TAG_W-1:0]                    written_tag_q;
  logic                                        stale_copy;
  logic                                        wrong_gone;
  logic                                        wrong_end;
  logic                                        wrong_class;
  logic                                        run_order;
  logic                                        run_reach;
  logic                                        wrong_link;
  logic [  ENTRY_CNT_W-1:0]                    held_total;
  logic                                        next_entry_beat;
  logic [  ENTRY_CNT_W-1:0]                    own_total;
  logic [  ENTRY_CNT_W-1:0]                    own_total_q;
  logic [  ENTRY_CNT_W-1:0]                    own_added_q;
  logic [  ENTRY_CNT_W-1:0]                    granted;
  logic                                        before_any;
  logic                                        before_any_q;
  logic                                        active_q;

  // Remember the last match end of the running job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_end_q <= '0;
    end else if (track_lane_done_valid && lane_track_done_ready) begin
      seen_q <= 1'b0;
    end else if (track_result_match_valid && result_track_match_ready) begin
      seen_q <= 1'b1;
      last_end_q <= track_result_match.end_pos;
    end
  end

  // Matches leave in end order within a job
  assert property (@(posedge clk) disable iff (!rst_n)
    (track_result_match_valid && seen_q) |-> (track_result_match.end_pos >= last_end_q))
  else $error("match end went backwards");

  assert property (@(posedge clk) disable iff (!rst_n)
    track_result_match_valid |-> (track_result_match.tag == cur_tag_q))
  else $error("match of another job");

  assert property (@(posedge clk) disable iff (!rst_n)
    track_result_match_valid |-> (track_result_match.valid != '0))
  else $error("match group without a match");

  // The group FIFO never takes a group while full
  assert property (@(posedge clk) disable iff (!rst_n)
    (match_push && !match_pop) |-> (match_count_q < 4'd8))
  else $error("match group FIFO overrun");

  // Positions advance strictly, four at most, and only below the watermark
  assert property (@(posedge clk) disable iff (!rst_n)
    advance.valid |-> (({1'b0, advance_pos} >= cur_next_q) && (advance.delta != '0) &&
                       (advance.delta <= 3'(LANE_BYTES)) &&
                       (POS_W'(advance_pos - cur_base_q) == POS_W'(advance.delta))))
  else $error("positions out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
    job_active_q |-> (cur_next_q[POS_W-1:0] == cur_base_q + POS_W'(1)))
  else $error("next position out of step with the processed one");

  assert property (@(posedge clk) disable iff (!rst_n)
    advance.valid |-> ({1'b0, advance_pos} < mark_limit))
  else $error("position processed past the watermark");

  assert property (@(posedge clk) disable iff (!rst_n) advance.valid |-> job_active_q)
  else $error("position processed without a job");

  // Ends in the update stage are recent enough for the four-bit ages
  always_comb begin
    ppk_track_slot_t one;
    stale_end = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_d_q[slot];
      if (group_d_q && one.valid &&
          (POSM_W'(POSM_W'(track_pos_q) - one.end_pos) >= POSM_W'(16))) begin
        stale_end = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !stale_end)
  else $error("end too old for the update stage");

  // Ends in stages B and C lie close enough behind the positions that the free tests read:
  // the applied position at most SLACK past them, and in stage C the processed one at most
  // BITMAP_W - 64 past them, so that no entry an end in flight can use is freed
  always_comb begin
    ppk_track_slot_t one;
    ppk_track_slot_t other;
    far_end = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_b_q[slot];
      other = slot_c_q[slot];
      if (group_b_q && one.valid &&
          (POSM_W'(POSM_W'(track_pos_q) - one.end_pos) > POSM_W'(SLACK))) begin
        far_end = 1'b1;
      end
      if (group_c_q && other.valid &&
          ((POSM_W'(POSM_W'(track_pos_q) - other.end_pos) > POSM_W'(SLACK)) ||
           (POSM_W'(POSM_W'(cur_base_q) - other.end_pos) > POSM_W'(BITMAP_W - 64)))) begin
        far_end = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !far_end)
  else $error("position processed too far past an end in flight");

  // Ends forwarded to stage C are recent enough for its four-bit ages
  always_comb begin
    ppk_track_slot_t one;
    stale_forward = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_d_q[slot];
      if (group_c_q && group_d_q && one.valid &&
          (POSM_W'(pos_c_q - one.end_pos) >= POSM_W'(1 << AGE_W))) begin
        stale_forward = 1'b1;
      end
      if (group_c_q && forward_valid_q[slot] &&
          (POSM_W'(pos_c_q - forward_end_q[slot]) >= POSM_W'(1 << AGE_W))) begin
        stale_forward = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !stale_forward)
  else $error("forwarded end too old for the test stage");

  // Every entry the update stage writes holds the job's tag and the event's key afterwards
  always_comb begin
    ppk_track_insert_t request;
    load_clash = 1'b0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      written[index] = |entry_insert_hit[index];
      written_key[index] = '0;
      for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
        request = insert[slot];
        if (entry_insert_hit[index][slot]) begin
          written_key[index] = {request.key.rule, request.key.comp};
        end
      end
      if (written[index] && entry_load[index]) begin
        load_clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      written_q <= written;
      written_key_q <= written_key;
      written_tag_q <= cur_tag_q;
    end
  end

  always_comb begin
    ppk_track_entry_t held;
    wrong_write = 1'b0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      if (written_q[index] && !(held.valid && (held.tag == written_tag_q) &&
                                ({held.key.rule, held.key.comp} == written_key_q[index]))) begin
        wrong_write = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !load_clash)
  else $error("restore and insert in one entry");

  // Each entry has one write port a cycle, since one group never holds two events of a key
  always_comb begin
    double_write = 1'b0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      if ($countones(entry_insert_hit[index]) > 1) begin
        double_write = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !double_write)
  else $error("two events of one group write one entry");

  assert property (@(posedge clk) disable iff (!rst_n) !wrong_write)
  else $error("entry written with another key or tag");

  // No two live entries share a key and a tag
  always_comb begin
    ppk_track_entry_t one;
    ppk_track_entry_t other;
    duplicate = 1'b0;
    for (int first = 0; first < TRACK_ENTRIES; first++) begin
      one = entries[first];
      for (int second = first + 1; second < TRACK_ENTRIES; second++) begin
        other = entries[second];
        if (one.valid && other.valid && (one.tag == other.tag) &&
            (one.key.rule == other.key.rule) && (one.key.comp == other.key.comp)) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two entries with one key");

  // The copy that stage D updates is the entry as the table holds it now, capped up to this
  // position, whether it was read in stage B or taken from a write still in flight
  always_comb begin
    ppk_track_slot_t             one;
    ppk_track_entry_t            held;
    logic [HIST_W-1:0]           row;
    logic [TRACK_ENTRIES-1:0]    place_row;
    logic [       BODY_W-1:0]    expect_body;
    stale_copy = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_d_q[slot];
      place_row = place_hit_d[slot];
      held = '0;
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        if (place_row[index]) begin
          held = entries[index];
        end
      end
      row = hist[one.out_key.class_id];
      expect_body = held.body;
      if (one.out_key.form != FORM_BITMAP) begin
        expect_body = lazy_caps(held.body, one.out_key.class_en, row[CAP_AGES-1:0],
                                POSM_W'(track_pos_q), held.newest);
      end
      if (group_d_q && want_insert[slot] && place_found[slot] &&
          ((place_newest_d_q[slot] != held.newest) || (place_body_d_q[slot] != expect_body))) begin
        stale_copy = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !stale_copy)
  else $error("update stage works on a stale copy of its entry");

  // Stage C tests a lazy cap by its age, and a write taken over brings its own marks, yet the
  // marks stage D applies are always those of the copy it updates at the group's end
  always_comb begin
    ppk_track_slot_t one;
    wrong_gone = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_d_q[slot];
      if (one.valid && (one.out_key.form != FORM_BITMAP) &&
          (place_gone_d_q[slot] != spans_gone(place_body_d_q[slot], group_end_d_q[slot],
                                              one.out_key))) begin
        wrong_gone = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) group_d_q |-> !wrong_gone)
  else $error("stage C marks differ from the runs gone in the copy stage D updates");

  // Stage D's registered end is that of its own group
  always_comb begin
    ppk_track_slot_t   one;
    logic [POSM_W-1:0] group_end;
    group_end = '0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_d_q[slot];
      if (one.valid) begin
        group_end = group_end | one.end_pos;
      end
    end
    wrong_end = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      if (group_end_d_q[slot] != group_end) begin
        wrong_end = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) group_d_q |-> !wrong_end)
  else $error("update stage with another group's end");

  // Runs of an entry are kept newest first, apart, and within reach of its newest end, so that
  // no run age wraps
  always_comb begin
    ppk_track_entry_t            held;
    ppk_track_span_t [SPANS-1:0] span;
    logic            [POSM_W-1:0] distance;
    run_order = 1'b0;
    run_reach = 1'b0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      span = held.body;
      if (held.valid && (held.key.form != FORM_BITMAP)) begin
        for (int newer = 0; newer < SPANS; newer++) begin
          distance = POSM_W'(held.newest - span[newer].first);
          if (span[newer].valid && (distance > POSM_W'(SPAN_REACH + SLACK) +
                                                POSM_W'(held.key.horizon))) begin
            run_reach = 1'b1;
          end
          distance = POSM_W'(span[newer].last - span[newer].first);
          if (span[newer].valid && (distance > POSM_W'(SPAN_REACH))) begin
            run_reach = 1'b1;
          end
          for (int older = newer + 1; older < SPANS; older++) begin
            distance = POSM_W'(span[newer].first - span[older].last);
            if (span[newer].valid && span[older].valid &&
                ((distance == '0) || distance[POSM_W-1])) begin
              run_order = 1'b1;
            end
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !run_order)
  else $error("runs of an entry out of order");

  assert property (@(posedge clk) disable iff (!rst_n) !run_reach)
  else $error("run of an entry reaches too far back");

  // The entry that a link-in event reads was written from a record with the same link
  always_comb begin
    ppk_track_slot_t          one;
    ppk_track_entry_t         held;
    logic [TRACK_ENTRIES-1:0] look_row;
    wrong_link = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_b_q[slot];
      look_row = look_hit_b[slot];
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        held = entries[index];
        if (group_b_q && one.valid && look_row[index] &&
            ((held.key.gap_min != one.gap_min) ||
             (held.key.merge_width != MERGE_W'(one.gap_max - one.gap_min)))) begin
          wrong_link = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !wrong_link)
  else $error("entry read with another link than its record gave");

  assert property (@(posedge clk) disable iff (!rst_n) cap_pos_q == POSM_W'(track_pos_q))
  else $error("stage C position copy out of step with the applied position");

  // Stage C selects the history of its link-out class by the one-hot decoded in stage B
  always_comb begin
    ppk_track_slot_t one;
    wrong_class = 1'b0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      one = slot_c_q[slot];
      if (out_class_c_q[slot] != (CLASSES'(1) << one.out_key.class_id)) begin
        wrong_class = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) group_c_q |-> !wrong_class)
  else $error("stage C class select out of step with its group");

  // The save's scan step is one-hot, since its slices are taken by an AND-OR
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(save_scan_q))
  else $error("save scan in two slices at once");

  // The next job's entry beats are taken only while the current job and the job before hold
  // no more than their usable entries, which leaves room for a whole saved context
  assign held_total = ENTRY_CNT_W'($countones(entry_held));
  assign next_entry_beat = ctx_valid && ctx_ready && !ctx_beat.error && !load_current &&
      (ctx_beat.index >= CTX_BEAT_W'(CTX_ENTRY_BEAT));

  assert property (@(posedge clk) disable iff (!rst_n)
    next_entry_beat |-> (held_total <= ENTRY_CNT_W'(USABLE_ENTRIES)))
  else $error("next job's entry taken while the table holds more than the usable entries");

  // A restore beat within the save limit always finds a free entry. Only memory that the engine
  // did not write can hold a context of more entries.
  assert property (@(posedge clk) disable iff (!rst_n)
    load_drop |-> (ctx_beat.index >= CTX_BEAT_W'(CTX_ENTRY_BEAT + SAVE_ENTRIES)))
  else $error("restore beat within the save limit dropped");

  // Count the current job's own entries as the allocation test does, a cycle late with that
  // cycle's allocations and restore, since an entry freed in the last cycle is still counted
  always_comb begin
    ppk_track_entry_t held;
    own_total = '0;
    before_any = 1'b0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      if (held.valid && !next_entry_q[index] && (held.tag == cur_tag_q)) begin
        own_total = own_total + ENTRY_CNT_W'(1);
      end
      if (held.valid && !next_entry_q[index] && (held.tag != cur_tag_q)) begin
        before_any = 1'b1;
      end
    end
    granted = ENTRY_CNT_W'($countones(want_alloc & alloc_ok));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_total_q <= '0;
      own_added_q <= '0;
      before_any_q <= 1'b0;
      active_q <= 1'b0;
    end else begin
      own_total_q <= own_total;
      own_added_q <= granted + ENTRY_CNT_W'(load_held);
      before_any_q <= before_any;
      active_q <= job_active_q;
    end
  end

  // An allocation is refused only once the job's own entries and those it takes in this cycle
  // reach its usable entries, never for entries that the job before still holds
  assert property (@(posedge clk) disable iff (!rst_n)
    (group_d_q && ((want_alloc & ~alloc_ok) != '0)) |->
        ((ENTRY_CNT_W + 1)'(own_total_q) + (ENTRY_CNT_W + 1)'(own_added_q) +
         (ENTRY_CNT_W + 1)'(granted) >= (ENTRY_CNT_W + 1)'(USABLE_ENTRIES)))
  else $error("allocation refused while the job holds fewer than its usable entries");

  // The groups wait only for entries of the job before, never for the next flow's restored
  // entries, which are freed only after the current job ends
  assert property (@(posedge clk) disable iff (!rst_n)
    (job_active_q && active_q && before_held_q) |-> before_any_q)
  else $error("groups wait for entries that are not the job before's");

endmodule
