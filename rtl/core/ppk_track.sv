// Lane gap tracker and sequencer

module ppk_track
  import ppk_pkg::*;
  import ppk_track_pkg::*;
#(
    // Kept for the top level's instance; every lane is alike
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned LANE_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   lane_track_job_valid,
    output logic                                   track_lane_job_ready,
    // The job's slot is the lane's business
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppk_track_job_t                         lane_track_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   lane_track_class_valid,
    output logic                                   track_lane_class_ready,
    input  ppk_class_beat_t                        lane_track_class,
    input  logic                                   lane_track_ctx_valid,
    output logic                                   track_lane_ctx_ready,
    input  ppk_ctx_beat_t                          lane_track_ctx,
    input  logic                                   lane_track_save_req_valid,
    output logic                                   track_lane_save_req_ready,
    input  logic            [           TAG_W-1:0] lane_track_save_tag,
    output logic                                   track_lane_save_valid,
    input  logic                                   lane_track_save_ready,
    output ppk_ctx_beat_t                          track_lane_save,
    output logic            [                 7:0] track_lane_save_count,
    output logic                                   track_lane_save_dropped,
    output logic                                   track_lane_done_valid,
    input  logic                                   lane_track_done_ready,
    output ppk_track_done_t                        track_lane_done,
    output logic                                   track_lane_mark_wait,
    input  logic            [EVENTS_PER_CYCLE-1:0] verify_track_event_valid,
    output logic                                   track_verify_event_ready,
    input  ppk_event_t      [EVENTS_PER_CYCLE-1:0] verify_track_event,
    input  ppk_watermark_t                         verify_track_watermark,
    output logic                                   track_result_match_valid,
    input  logic                                   result_track_match_ready,
    output ppk_match_t                             track_result_match,
    output logic                                   track_csr_idle
);

  localparam int unsigned EVENTS = EVENTS_PER_CYCLE;
  localparam int unsigned EVENT_BEAT_W = EVENTS * (1 + $bits(ppk_event_t));
  localparam int unsigned CLASS_BEAT_W = $bits(ppk_class_beat_t);
  localparam int unsigned MATCH_DEPTH = 24;
  localparam int unsigned EVENT_BEATS = 16;
  localparam int unsigned MATCH_PTR_W = $clog2(MATCH_DEPTH);
  localparam int unsigned MATCH_CNT_W = $clog2(MATCH_DEPTH + 1);
  localparam logic [POS_W:0] NO_LIMIT = {1'b1, {POS_W{1'b0}}};

  // --------------------------------------------------------------------------
  // Inputs

  logic                                            event_fifo_valid;
  logic                                            event_fifo_ready;
  logic            [EVENT_BEAT_W-1:0]              event_fifo_data;
  logic                                            event_head_valid_q;
  logic            [EVENT_BEAT_W-1:0]              event_head_q;
  logic            [      EVENTS-1:0]              head_valid;
  ppk_event_t      [      EVENTS-1:0]              head_event;
  logic            [      EVENTS-1:0]              head_used_q;
  logic            [      EVENTS-1:0]              head_left;
  logic            [      EVENTS-1:0]              group_mask;
  logic                                            group_present;
  // Only the first event's tag and end are compared
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_event_t                                      group_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            event_pop;
  logic                                            class_fifo_valid;
  logic                                            class_fifo_ready;
  logic            [CLASS_BEAT_W-1:0]              class_fifo_data;
  ppk_class_beat_t                                 class_head;
  logic            [  LANE_BYTES-1:0]              head_bytes;
  logic            [  LANE_BYTES-1:0][CLASSES-1:0] head_classes;

  // Hold a whole position's events even at one per beat, since the watermark cannot pass
  // the position until the last of them is taken
  ppk_fifo #(
      .WIDTH(EVENT_BEAT_W),
      .DEPTH(EVENT_BEATS)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|verify_track_event_valid),
      .in_ready (track_verify_event_ready),
      .in_data  ({verify_track_event_valid, verify_track_event}),
      .out_valid(event_fifo_valid),
      .out_ready(event_fifo_ready),
      .out_data (event_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ppk_fifo #(
      .WIDTH(CLASS_BEAT_W),
      .DEPTH(2)
  ) u_class_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_track_class_valid),
      .in_ready (track_lane_class_ready),
      .in_data  (lane_track_class),
      .out_valid(class_fifo_valid),
      .out_ready(class_fifo_ready),
      .out_data (class_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold the head beat in a register, so the scheduler starts from flops, not the FIFO's read mux
  assign event_fifo_ready = !event_head_valid_q || event_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_head_valid_q <= 1'b0;
    end else if (event_fifo_ready) begin
      event_head_valid_q <= event_fifo_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_fifo_ready && event_fifo_valid) begin
      event_head_q <= event_fifo_data;
    end
  end

  assign {head_valid, head_event} = event_head_q;
  assign class_head = class_fifo_data;
  assign head_bytes = class_head.valid;
  assign head_classes = class_head.classes;
  assign head_left = event_head_valid_q ? (head_valid & ~head_used_q) : '0;

  // Gather the head beat's events that end at its lowest remaining position
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_event_t item;
    /* verilator lint_on UNUSEDSIGNAL */
    group_first   = '0;
    group_present = 1'b0;
    for (int slot = EVENTS - 1; slot >= 0; slot--) begin
      if (head_left[slot]) begin
        group_first   = head_event[slot];
        group_present = 1'b1;
      end
    end
    for (int slot = 0; slot < EVENTS; slot++) begin
      item = head_event[slot];
      group_mask[slot] = head_left[slot] && (item.tag == group_first.tag) &&
          (item.end_pos == group_first.end_pos);
    end
  end

  // --------------------------------------------------------------------------
  // Watermarks, latched per tag so a verifier running ahead is not lost

  ppk_watermark_t                                                        mark_last_q;
  logic               [     JOB_TAGS-1:0][        POS_W-1:0]             mark_pos_q;
  logic               [     JOB_TAGS-1:0]                                mark_passed_q;
  logic               [     JOB_TAGS-1:0]                                mark_stale_q;
  logic                                                                  mark_change;
  logic               [     JOB_TAGS-1:0][        POS_W-1:0]             mark_pos_d;
  logic                                                                  event_mark_valid_q;
  logic                                                                  event_mark_new_q;
  logic               [        TAG_W-1:0]                                event_mark_tag_q;
  logic               [        POS_W-1:0]                                event_mark_pos_q;

  // --------------------------------------------------------------------------
  // Job state

  logic                                                                  job_active_q;
  logic               [        TAG_W-1:0]                                cur_tag_q;
  logic               [        TAG_W-1:0]                                prev_tag_q;
  logic                                                                  prev_valid_q;
  logic               [        POS_W-1:0]                                cur_base_q;
  logic               [          POS_W:0]                                cur_next_q;
  logic                                                                  last_seen_q;
  logic                                                                  retrigger_q;
  logic                                                                  overflow_q;
  logic                                                                  done_valid_q;
  logic                                                                  job_take;
  logic                                                                  done_take;
  logic                                                                  done_set;
  logic               [     JOB_TAGS-1:0]                                load_lost_q;
  logic               [          POS_W:0]                                mark_limit;

  // --------------------------------------------------------------------------
  // Scheduler

  logic                                                                  class_current;
  logic                                                                  event_current;
  logic               [   LANE_BYTES-1:0]                                byte_apply;
  logic               [   LANE_BYTES-1:0]                                byte_pending;
  logic               [        POS_W-1:0]                                advance_pos;
  logic               [          POS_W:0]                                advance_next;
  logic                                                                  beat_finished;
  logic                                                                  mark_wait;
  logic                                                                  mark_wait_q;
  ppk_track_advance_t                                                    advance;
  logic               [      CLASSES-1:0][   LANE_BYTES-1:0]             advance_fail;
  ppk_track_advance_t                                                    advance_q;
  logic               [      CLASSES-1:0][   LANE_BYTES-1:0]             advance_fail_q;
  logic               [        POS_W-1:0]                                track_pos_q;
  logic                                                                  issue;
  logic                                                                  match_room;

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
  logic               [       EVENTS-1:0][     BITMAP_W-1:0]             hist_in_b;
  ppk_track_slot_t    [       EVENTS-1:0]                                slot_c_q;
  logic                                                                  group_c_q;
  logic               [  MATCH_CNT_W-1:0]                                last_c_q;
  ppk_track_entry_t   [       EVENTS-1:0]                                entry_c_q;
  logic               [       POSM_W-1:0]                                pos_c_q;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] start_age_c_q;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] near_age_c_q;
  logic               [       EVENTS-1:0][       STARTS-1:0][POSM_W-1:0] far_age_c_q;
  logic               [       EVENTS-1:0][     BITMAP_W-1:0]             hist_in_c_q;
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
  logic               [       EVENTS-1:0][        AGE_W-1:0]             end_age;
  logic               [       POSM_W-1:0]                                group_end_d;
  logic               [        AGE_W-1:0]                                group_age_d;
  logic               [       EVENTS-1:0]                                cap_valid;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             cap;
  logic               [       EVENTS-1:0]                                want_match;
  logic               [       EVENTS-1:0]                                want_insert;
  logic               [       EVENTS-1:0]                                want_alloc;
  logic               [       EVENTS-1:0]                                alloc_ok;
  logic               [       EVENTS-1:0][TRACK_ENTRIES-1:0]             alloc_pick;
  logic                                                                  alloc_denied;
  ppk_track_insert_t  [       EVENTS-1:0]                                insert;
  logic               [       EVENTS-1:0]                                alloc_made_q;
  logic               [       EVENTS-1:0][RULE_W+COMP_W-1:0]             alloc_key_q;
  logic               [       EVENTS-1:0]                                forward_valid_q;
  logic               [       EVENTS-1:0][       POSM_W-1:0]             forward_end_q;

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

  // --------------------------------------------------------------------------
  // Entries

  ppk_track_entry_t [TRACK_ENTRIES-1:0]                    entries;
  logic             [TRACK_ENTRIES-1:0]                    entry_valid;
  logic             [TRACK_ENTRIES-1:0][       EVENTS-1:0] entry_insert_hit;
  logic             [TRACK_ENTRIES-1:0]                    entry_load;
  logic             [TRACK_ENTRIES-1:0]                    entry_retrigger;
  logic             [TRACK_ENTRIES-1:0]                    entry_overflow;
  logic             [TRACK_ENTRIES-1:0]                    release_mask;
  logic             [TRACK_ENTRIES-1:0]                    sweep_mask;
  logic                                                    clear_valid;
  logic             [       EVENTS-1:0]                    cand_valid_q;
  logic             [       EVENTS-1:0][TRACK_ENTRIES-1:0] cand_row_q;
  logic                                                    load_cand_valid_q;
  logic             [TRACK_ENTRIES-1:0]                    load_cand_row_q;
  logic             [TRACK_ENTRIES-1:0]                    cand_mask_q;
  logic             [TRACK_ENTRIES-1:0]                    pick_mask;
  logic             [       EVENTS-1:0]                    pick_found;
  logic             [       EVENTS-1:0][TRACK_ENTRIES-1:0] pick_row;
  logic                                                    load_pick_found;
  logic             [TRACK_ENTRIES-1:0]                    load_pick_row;
  logic             [  ENTRY_CNT_W-1:0]                    free_count_q;
  logic                                                    load_valid;
  ppk_track_entry_t                                        load_entry;
  logic                                                    load_drop;
  logic             [        TAG_W-1:0]                    load_tag;

  // --------------------------------------------------------------------------
  // Class history, save and matches

  logic             [      CLASSES-1:0][       HIST_W-1:0] hist;
  logic                                                    restore_valid;
  logic             [              1:0]                    restore_beat;
  logic             [              1:0]                    save_beat;
  logic             [       WORD_W-1:0]                    save_data;
  logic                                                    save_busy;
  logic                                                    save_allowed;
  ppk_match_t       [  MATCH_DEPTH-1:0]                    match_q;
  logic             [  MATCH_PTR_W-1:0]                    match_write_q;
  logic             [  MATCH_PTR_W-1:0]                    match_read_q;
  logic             [  MATCH_CNT_W-1:0]                    match_count_q;
  logic             [  MATCH_CNT_W-1:0]                    match_pushes;
  logic                                                    match_pop;

  // ==========================================================================
  // Watermark table

  assign mark_change = (verify_track_watermark != mark_last_q);

  // Note the newest event taken. Events come in end order, so every event below it has been
  // sent, and the verifier's own mark can trail it while the event FIFO is full.
  always_ff @(posedge clk or negedge rst_n) begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_event_t item;
    /* verilator lint_on UNUSEDSIGNAL */
    if (!rst_n) begin
      event_mark_valid_q <= 1'b0;
      event_mark_new_q   <= 1'b0;
      event_mark_tag_q   <= '0;
      event_mark_pos_q   <= '0;
    end else begin
      event_mark_new_q <= (|verify_track_event_valid) && track_verify_event_ready;
      if ((|verify_track_event_valid) && track_verify_event_ready) begin
        event_mark_valid_q <= 1'b1;
      end else if (done_take && (event_mark_tag_q == cur_tag_q)) begin
        event_mark_valid_q <= 1'b0;
      end
      for (int slot = 0; slot < EVENTS; slot++) begin
        item = verify_track_event[slot];
        if (verify_track_event_valid[slot] && track_verify_event_ready) begin
          event_mark_tag_q <= item.tag;
          event_mark_pos_q <= item.end_pos;
        end
      end
    end
  end

  // Take the higher of the two marks for a tag, and clear it when its job ends
  always_comb begin
    mark_pos_d = mark_pos_q;
    if (event_mark_new_q && (event_mark_pos_q > mark_pos_q[event_mark_tag_q])) begin
      mark_pos_d[event_mark_tag_q] = event_mark_pos_q;
    end
    if (mark_change) begin
      mark_pos_d[verify_track_watermark.tag] = verify_track_watermark.pos;
      if (event_mark_valid_q && (event_mark_tag_q == verify_track_watermark.tag) &&
          (event_mark_pos_q > verify_track_watermark.pos)) begin
        mark_pos_d[verify_track_watermark.tag] = event_mark_pos_q;
      end
    end
    if (done_take) begin
      mark_pos_d[cur_tag_q] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_last_q <= '0;
      mark_pos_q <= '0;
      mark_passed_q <= '0;
      mark_stale_q <= '0;
    end else begin
      mark_last_q <= verify_track_watermark;
      mark_pos_q  <= mark_pos_d;
      if (mark_change) begin
        if (verify_track_watermark.tag != mark_last_q.tag) begin
          if (!mark_stale_q[mark_last_q.tag]) begin
            mark_passed_q[mark_last_q.tag] <= 1'b1;
          end
          mark_passed_q[verify_track_watermark.tag] <= 1'b0;
          mark_stale_q[verify_track_watermark.tag]  <= 1'b0;
        end
      end
      // Forget a finished job's marks; a verifier still showing its tag will move on later
      if (done_take) begin
        mark_passed_q[cur_tag_q] <= 1'b0;
        mark_stale_q[cur_tag_q]  <= (verify_track_watermark.tag == cur_tag_q);
      end
    end
  end

  assign mark_limit = mark_passed_q[cur_tag_q] ? NO_LIMIT : {1'b0, mark_pos_q[cur_tag_q]};

  // ==========================================================================
  // Scheduler: class failures up to a few positions past the oldest event, events once
  // their position's failures are in

  assign class_current = class_fifo_valid && job_active_q && !done_valid_q &&
      (class_head.tag == cur_tag_q);
  assign event_current = group_present && job_active_q && (group_first.tag == cur_tag_q);

  // Compare positions one bit wider, since a job at offset 0 starts below the first byte
  always_comb begin
    logic [POS_W:0] byte_pos;
    logic           open;
    byte_apply = '0;
    byte_pending = '0;
    advance_pos = cur_base_q;
    advance_next = cur_next_q;
    open = class_current;
    for (int index = 0; index < LANE_BYTES; index++) begin
      byte_pos = {1'b0, class_head.pos} + (POS_W + 1)'(index);
      byte_pending[index] = head_bytes[index] && (byte_pos >= cur_next_q);
      if (byte_pending[index]) begin
        if (open && (byte_pos < mark_limit) && (!event_current ||
            (byte_pos <= {1'b0, group_first.end_pos} + (POS_W + 1)'(AHEAD)))) begin
          byte_apply[index] = 1'b1;
          advance_pos = byte_pos[POS_W-1:0];
          advance_next = byte_pos + (POS_W + 1)'(1);
        end else begin
          open = 1'b0;
        end
      end
    end
    beat_finished = class_current && (byte_pending == byte_apply);
  end

  assign class_fifo_ready = beat_finished;

  // Tell the lane when the head beat waits for the verifier's mark and nothing else
  always_comb begin
    logic [POS_W:0] wait_pos;
    logic           wait_found;
    mark_wait = 1'b0;
    wait_found = 1'b0;
    for (int index = 0; index < LANE_BYTES; index++) begin
      wait_pos = {1'b0, class_head.pos} + (POS_W + 1)'(index);
      if (!wait_found && byte_pending[index] && !byte_apply[index]) begin
        wait_found = 1'b1;
        mark_wait = class_current && (wait_pos >= mark_limit) && (!event_current ||
            (wait_pos <= {1'b0, group_first.end_pos} + (POS_W + 1)'(AHEAD)));
      end
    end
  end

  // Register it off the scheduler's path, since it only feeds the lane state counters. Keep
  // it while a beat is taken, because the lane still sees its class FIFO full then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_wait_q <= 1'b0;
    end else if (!beat_finished) begin
      mark_wait_q <= mark_wait;
    end
  end

  assign track_lane_mark_wait = mark_wait_q;

  // Collect the failures of the positions processed this cycle
  always_comb begin
    // Ages below four need two bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     POS_W-1:0]             age;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [   CLASSES-1:0]             byte_classes;
    logic [LANE_BYTES-1:0]             class_fail;
    logic [   CLASSES-1:0]             fail_any;
    logic [   CLASSES-1:0][POSM_W-1:0] fail_first;
    age = '0;
    advance_fail = '0;
    fail_any = '0;
    fail_first = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      class_fail = '0;
      for (int index = LANE_BYTES - 1; index >= 0; index--) begin
        byte_classes = head_classes[index];
        if (byte_apply[index] && !byte_classes[class_index]) begin
          age = advance_pos - class_head.pos - POS_W'(index);
          class_fail = class_fail | (LANE_BYTES'(1) << age[1:0]);
          fail_any[class_index] = 1'b1;
          fail_first[class_index] = POSM_W'(class_head.pos + POS_W'(index));
        end
      end
      advance_fail[class_index] = class_fail;
    end
    advance.valid = |byte_apply;
    advance.delta = 3'(advance_pos - cur_base_q);
    advance.fail_any = fail_any;
    advance.fail_first = fail_first;
  end

  // Register the advance, so the entries and the history apply it a cycle after the
  // scheduler; the applied position trails the scheduler's by that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= '0;
      advance_fail_q <= '0;
      track_pos_q <= '0;
    end else begin
      advance_q <= advance;
      advance_fail_q <= advance_fail;
      track_pos_q <= cur_base_q;
    end
  end

  // Keep room for every last component in flight and a whole new group
  assign match_room = (MATCH_CNT_W + 2)'(match_count_q) + (MATCH_CNT_W + 2)'(last_b_q) +
      (MATCH_CNT_W + 2)'(last_c_q) + (MATCH_CNT_W + 2)'(last_d_q) +
      (MATCH_CNT_W + 2)'(EVENTS) <= (MATCH_CNT_W + 2)'(MATCH_DEPTH);
  assign issue = event_current && ({1'b0, group_first.end_pos} < cur_next_q) && match_room &&
      !done_valid_q;

  // Consume the head beat once its last group is issued
  assign event_pop = issue && (group_mask == head_left);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_used_q <= '0;
    end else if (event_pop) begin
      head_used_q <= '0;
    end else if (issue) begin
      head_used_q <= head_used_q | group_mask;
    end
  end

  // ==========================================================================
  // Stage A: decode the group and look up both keys of each event

  always_comb begin
    logic            [POS_W:0]                start_pos;
    logic            [POS_W:0]                depth_limit;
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
      depth_limit = (POS_W + 1)'(rec.offset_start) + (POS_W + 1)'(rec.depth_end);
      end_ok = ((rec.depth_end == '0) || ({1'b0, item.end_pos} < depth_limit)) &&
          ((rec.within_end == '0) || (item.end_pos < POS_W'(rec.within_end)));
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
        same_rule = held.valid && (held.tag == cur_tag_q) && (held.key.rule == one.rule);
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

  // Read the previous component's entry
  always_comb begin
    logic             [TRACK_ENTRIES-1:0] look_row;
    ppk_track_entry_t                     held;
    for (int slot = 0; slot < EVENTS; slot++) begin
      look_row = look_hit_b[slot];
      held = '0;
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        if (look_row[index]) begin
          held = held | entries[index];
        end
      end
      held.tag = '0;
      held.key = '0;
      held.newest = '0;
      look_entry[slot] = held;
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
      event_age = POSM_W'(track_pos_q) - one.end_pos;
      for (int start = 0; start < STARTS; start++) begin
        start_row[start] = event_age + POSM_W'(back[start]);
        near_row[start]  = start_row[start] + POSM_W'(1) + POSM_W'(one.gap_min);
        far_row[start]   = start_row[start] + POSM_W'(1) + POSM_W'(one.gap_max);
      end
      start_age_b[slot] = start_row;
      near_age_b[slot] = near_row;
      far_age_b[slot] = far_row;
      row = hist[one.class_id];
      hist_in_b[slot] = row[BITMAP_W-1:0];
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
      pos_c_q <= POSM_W'(track_pos_q);
      start_age_c_q <= start_age_b;
      near_age_c_q <= near_age_b;
      far_age_c_q <= far_age_b;
      hist_in_c_q <= hist_in_b;
      place_hit_c_q <= place_hit_b;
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

  always_ff @(posedge clk) begin
    if (group_c_q) begin
      slot_d_q <= slot_c_q;
      satisfied_d_q <= satisfied;
      place_hit_d_q <= place_hit_c;
      same_key_d_q <= same_key_c;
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

  // Take the group's end, which all its events share, and its age
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    group_end_d = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d_q[slot];
      if (one.valid) begin
        group_end_d = group_end_d | one.end_pos;
      end
    end
    group_age_d = AGE_W'(POSM_W'(track_pos_q) - group_end_d);
    for (int slot = 0; slot < EVENTS; slot++) begin
      end_age[slot] = group_age_d;
    end
  end

  // Find the first failing byte of the outgoing link after each end, up to this position and
  // then in this cycle's advance, which the entries would otherwise apply themselves
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t one;
    logic [HIST_W-1:0] row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CLASSES-1:0] fail_any;
    logic [CLASSES-1:0][POSM_W-1:0] fail_first;
    fail_any   = advance_q.fail_any;
    fail_first = advance_q.fail_first;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d_q[slot];
      row = hist[one.out_key.class_id];
      cap_valid[slot] = 1'b0;
      cap[slot] = '0;
      for (int age = 0; age < (1 << AGE_W); age++) begin
        if ((AGE_W'(age) < end_age[slot]) && one.out_key.class_en && row[age]) begin
          cap_valid[slot] = 1'b1;
          cap[slot] = POSM_W'(track_pos_q) - POSM_W'(age);
        end
      end
      if (!cap_valid[slot] && advance_q.valid && one.out_key.class_en &&
          fail_any[one.out_key.class_id]) begin
        cap_valid[slot] = 1'b1;
        cap[slot] = fail_first[one.out_key.class_id];
      end
    end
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
      alloc_pick[slot] = cand_row_q[rank[EVENT_W-1:0]];
      if (want_alloc[slot]) begin
        alloc_ok[slot] = cand_valid_q[rank[EVENT_W-1:0]] &&
            (free_count_q >= ENTRY_CNT_W'(EVENT_RESERVE));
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
      entry_load[index] = load_valid && load_cand_row_q[index];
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

  // ==========================================================================
  // Entry table

  // Decode the start here, not in the entry's port list, where Icarus reads the enum
  // comparison as unknown and the clear is lost
  assign clear_valid = job_take && (lane_track_job.start == TRACK_CLEAR);

  for (genvar index = 0; index < TRACK_ENTRIES; index++) begin : g_entry
    ppk_track_entry u_entry (
        .clk          (clk),
        .rst_n        (rst_n),
        .cur_tag      (cur_tag_q),
        .cur_pos      (POSM_W'(track_pos_q)),
        .advance      (advance_q),
        .insert_hit   (entry_insert_hit[index]),
        .insert       (insert),
        .insert_end   (group_end_d),
        .insert_age   (group_age_d),
        .load_valid   (entry_load[index]),
        .load_entry   (load_entry),
        .clear_valid  (clear_valid),
        .clear_tag    (lane_track_job.tag),
        .release_valid(release_mask[index] || sweep_mask[index]),
        .entry        (entries[index]),
        .retrigger    (entry_retrigger[index]),
        .overflow     (entry_overflow[index])
    );
    assign entry_valid[index] = entries[index].valid;
  end

  // Drop entries of jobs that were never saved, keeping the new job and the one before it
  always_comb begin
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_entry_t held;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = entries[index];
      sweep_mask[index] = job_take && held.valid && (held.tag != lane_track_job.tag) &&
          !(prev_valid_q && (held.tag == prev_tag_q));
    end
  end

  // Pick free entries for the next cycle, skipping this cycle's picks: the highest for a
  // restore and the four lowest of the rest for allocations, found in log steps. A restore
  // goes first, because allocations wait for 34 free entries anyway.
  always_comb begin
    logic [TRACK_ENTRIES-1:0]      avail;
    logic [TRACK_ENTRIES-1:0][2:0] below;
    logic [TRACK_ENTRIES-1:0][2:0] prior;
    logic [TRACK_ENTRIES-1:0]      spare;
    logic [TRACK_ENTRIES-1:0]      above;
    logic [TRACK_ENTRIES-1:0]      onehot;
    logic [              3:0]      sum;
    avail = ~entry_valid & ~cand_mask_q;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      below[index] = 3'(avail[index]);
    end
    for (int shift = 1; shift < TRACK_ENTRIES; shift = shift * 2) begin
      prior = below;
      for (int index = shift; index < TRACK_ENTRIES; index++) begin
        sum = 4'(prior[index]) + 4'(prior[index-shift]);
        below[index] = (sum > 4'(EVENTS + 1)) ? 3'(EVENTS + 1) : 3'(sum);
      end
    end
    above = avail >> 1;
    for (int shift = 1; shift < TRACK_ENTRIES; shift = shift * 2) begin
      above = above | (above >> shift);
    end
    spare = avail & ~above;
    load_pick_found = (spare != '0);
    load_pick_row = spare;
    pick_mask = spare;
    for (int slot = 0; slot < EVENTS; slot++) begin
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        onehot[index] = avail[index] && !spare[index] && (below[index] == 3'(slot + 1));
      end
      pick_found[slot] = (onehot != '0);
      pick_row[slot] = onehot;
      pick_mask = pick_mask | onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    logic [ENTRY_CNT_W-1:0] free_count;
    if (!rst_n) begin
      cand_valid_q <= '0;
      cand_row_q <= '0;
      load_cand_valid_q <= 1'b0;
      load_cand_row_q <= '0;
      cand_mask_q <= '0;
      free_count_q <= '0;
    end else begin
      free_count = '0;
      for (int index = 0; index < TRACK_ENTRIES; index++) begin
        free_count = free_count + ENTRY_CNT_W'(!entry_valid[index]);
      end
      free_count_q <= free_count;
      cand_mask_q  <= pick_mask;
      for (int slot = 0; slot < EVENTS; slot++) begin
        cand_valid_q[slot] <= 1'b0;
        if (pick_found[slot]) begin
          cand_valid_q[slot] <= 1'b1;
          cand_row_q[slot]   <= pick_row[slot];
        end
      end
      load_cand_valid_q <= load_pick_found;
      if (load_pick_found) begin
        load_cand_row_q <= load_pick_row;
      end
    end
  end

  // ==========================================================================
  // Class history and context streams

  ppk_track_class u_class (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance_valid  (advance_q.valid),
      .advance_delta  (advance_q.delta),
      .advance_fail   (advance_fail_q),
      .start_valid    (job_take),
      .start_tag      (lane_track_job.tag),
      .capture_valid  (done_set),
      .restore_valid  (restore_valid),
      .restore_current(job_active_q && (lane_track_ctx.tag == cur_tag_q)),
      .restore_tag    (lane_track_ctx.tag),
      .restore_beat   (restore_beat),
      .restore_data   (lane_track_ctx.data),
      .save_beat      (save_beat),
      .save_data      (save_data),
      .hist           (hist)
  );

  assign save_allowed = !(job_active_q && (lane_track_save_tag == cur_tag_q));

  ppk_track_save u_save (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lane_track_ctx_valid     (lane_track_ctx_valid),
      .track_lane_ctx_ready     (track_lane_ctx_ready),
      .lane_track_ctx           (lane_track_ctx),
      .lane_track_save_req_valid(lane_track_save_req_valid),
      .track_lane_save_req_ready(track_lane_save_req_ready),
      .lane_track_save_tag      (lane_track_save_tag),
      .track_lane_save_valid    (track_lane_save_valid),
      .lane_track_save_ready    (lane_track_save_ready),
      .track_lane_save          (track_lane_save),
      .track_lane_save_count    (track_lane_save_count),
      .track_lane_save_dropped  (track_lane_save_dropped),
      .save_allowed             (save_allowed),
      .entries                  (entries),
      .load_cand_valid          (load_cand_valid_q),
      .load_valid               (load_valid),
      .load_entry               (load_entry),
      .load_drop                (load_drop),
      .load_tag                 (load_tag),
      .restore_valid            (restore_valid),
      .restore_beat             (restore_beat),
      .save_beat                (save_beat),
      .save_data                (save_data),
      .release_mask             (release_mask),
      .save_busy                (save_busy)
  );

  // ==========================================================================
  // Matches, in end order

  always_comb begin
    match_pushes = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      match_pushes = match_pushes + MATCH_CNT_W'(want_match[slot]);
    end
  end

  assign match_pop = track_result_match_valid && result_track_match_ready;

  // Step a FIFO pointer, which wraps at a depth that is not a power of two
  function automatic logic [MATCH_PTR_W-1:0] match_step(input logic [MATCH_PTR_W-1:0] pointer,
                                                        input logic [MATCH_CNT_W-1:0] count);
    logic [MATCH_PTR_W:0] sum;
    sum = (MATCH_PTR_W + 1)'(pointer) + (MATCH_PTR_W + 1)'(count);
    if (sum >= (MATCH_PTR_W + 1)'(MATCH_DEPTH)) begin
      sum = sum - (MATCH_PTR_W + 1)'(MATCH_DEPTH);
    end
    return MATCH_PTR_W'(sum);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_write_q <= '0;
      match_read_q  <= '0;
      match_count_q <= '0;
    end else begin
      match_write_q <= match_step(match_write_q, match_pushes);
      match_read_q  <= match_step(match_read_q, MATCH_CNT_W'(match_pop));
      match_count_q <= match_count_q + match_pushes - MATCH_CNT_W'(match_pop);
    end
  end

  always_ff @(posedge clk) begin
    logic            [MATCH_PTR_W-1:0] place;
    // Whole-record copy, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_track_slot_t                   one;
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_match_t                        found;
    place = match_write_q;
    for (int slot = 0; slot < EVENTS; slot++) begin
      one = slot_d_q[slot];
      found.tag = cur_tag_q;
      found.rule = one.rule;
      found.end_pos = track_pos_q - POS_W'(end_age[slot]);
      if (want_match[slot]) begin
        match_q[place] <= found;
        place = match_step(place, MATCH_CNT_W'(1));
      end
    end
  end

  assign track_result_match_valid = (match_count_q != '0);
  // Guard the read past the last entry, which the wrapping pointer never reaches
  assign track_result_match = (match_read_q < MATCH_PTR_W'(MATCH_DEPTH)) ? match_q[match_read_q] :
      '0;

  // ==========================================================================
  // Job start and end

  assign track_lane_job_ready = !job_active_q;
  assign job_take = lane_track_job_valid && track_lane_job_ready;
  assign done_set = job_active_q && last_seen_q && !done_valid_q && !group_b_q && !group_c_q &&
      !group_d_q && !advance_q.valid && !event_current && (match_count_q == '0);
  assign done_take = done_valid_q && lane_track_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      cur_tag_q <= '0;
      prev_tag_q <= '0;
      prev_valid_q <= 1'b0;
      cur_base_q <= '0;
      cur_next_q <= '0;
      last_seen_q <= 1'b0;
      retrigger_q <= 1'b0;
      overflow_q <= 1'b0;
      done_valid_q <= 1'b0;
      load_lost_q <= '0;
    end else begin
      if (job_take) begin
        job_active_q <= 1'b1;
        cur_tag_q <= lane_track_job.tag;
        cur_base_q <= lane_track_job.start_pos - POS_W'(1);
        cur_next_q <= {1'b0, lane_track_job.start_pos};
        last_seen_q <= 1'b0;
        retrigger_q <= 1'b0;
        overflow_q <= load_lost_q[lane_track_job.tag] && (lane_track_job.start == TRACK_KEEP);
        load_lost_q[lane_track_job.tag] <= 1'b0;
      end else begin
        if (advance.valid) begin
          cur_base_q <= advance_pos;
          cur_next_q <= advance_next;
        end
        if (beat_finished && class_head.last) begin
          last_seen_q <= 1'b1;
        end
        if (|entry_retrigger) begin
          retrigger_q <= 1'b1;
        end
        if ((|entry_overflow) || (group_d_q && alloc_denied)) begin
          overflow_q <= 1'b1;
        end
      end
      if (load_drop) begin
        load_lost_q[load_tag] <= 1'b1;
        if (job_active_q && (load_tag == cur_tag_q)) begin
          overflow_q <= 1'b1;
        end
      end
      if (done_set) begin
        done_valid_q <= 1'b1;
      end else if (done_take) begin
        done_valid_q <= 1'b0;
        job_active_q <= 1'b0;
        prev_tag_q   <= cur_tag_q;
        prev_valid_q <= 1'b1;
      end
    end
  end

  always_comb begin
    track_lane_done = '0;
    track_lane_done.tag = cur_tag_q;
    track_lane_done.status[ST_RETRIGGER] = retrigger_q;
    track_lane_done.status[ST_OVERFLOW] = overflow_q;
  end

  assign track_lane_done_valid = done_valid_q;

  assign track_csr_idle = !job_active_q && !save_busy && !event_fifo_valid &&
      !event_head_valid_q && !class_fifo_valid && !group_b_q && !group_c_q && !group_d_q &&
      !advance_q.valid && (match_count_q == '0);

endmodule
