// Tracker input and scheduler

module ppk_track_sched
  import ppk_pkg::*;
  import ppk_track_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,

    // Verifier events and watermark
    input  logic               [EVENTS_PER_CYCLE-1:0]                 verify_track_event_valid,
    output logic                                                      track_verify_event_ready,
    input  ppk_event_t         [EVENTS_PER_CYCLE-1:0]                 verify_track_event,
    input  ppk_watermark_t                                            verify_track_watermark,

    // Lane class beats
    input  logic                                                      lane_track_class_valid,
    output logic                                                      track_lane_class_ready,
    input  ppk_class_beat_t                                           lane_track_class,

    // Job state
    input  logic                                                      job_active,
    input  logic               [           TAG_W-1:0]                 cur_tag,
    input  logic               [           POS_W-1:0]                 cur_base,
    input  logic               [          MARK_W-1:0]                 cur_next,
    input  logic                                                      done_valid,
    input  logic                                                      done_take,
    input  logic                                                      match_room,

    // Issued group
    output logic                                                      issue,
    output ppk_event_t         [EVENTS_PER_CYCLE-1:0]                 head_event,
    output logic               [EVENTS_PER_CYCLE-1:0]                 group_mask,
    output logic                                                      event_current,

    // Advance, now and as applied a cycle later
    output logic                                                      advance_valid,
    output logic               [           POS_W-1:0]                 advance_pos,
    output logic               [          MARK_W-1:0]                 advance_next,
    output logic                                                      beat_finished,
    output logic                                                      beat_last,
    output ppk_track_advance_t                                        applied_advance,
    output logic               [         CLASSES-1:0][LANE_BYTES-1:0] applied_fail,
    output logic               [           POS_W-1:0]                 applied_pos,
    output logic                                                      sched_idle,
    output logic                                                      mark_wait
);

  localparam int unsigned EVENTS = EVENTS_PER_CYCLE;
  localparam int unsigned EVENT_BEAT_W = EVENTS * (1 + $bits(ppk_event_t));
  localparam int unsigned CLASS_BEAT_W = $bits(ppk_class_beat_t);
  localparam int unsigned CLASS_POS_W = (LANE_BYTES + 1) * MARK_W;
  localparam int unsigned EVENT_BEATS = 16;
  localparam logic [MARK_W-1:0] NO_LIMIT = {1'b1, {POS_W{1'b0}}};

  // --------------------------------------------------------------------------
  // Inputs

  logic                                            event_fifo_valid;
  logic                                            event_fifo_ready;
  logic            [EVENT_BEAT_W-1:0]              event_fifo_data;
  logic                                            event_head_valid_q;
  logic            [EVENT_BEAT_W-1:0]              event_head_q;
  logic            [      EVENTS-1:0]              head_valid;
  logic            [      EVENTS-1:0]              head_used_q;
  logic            [      EVENTS-1:0]              head_left;
  logic            [      EVENTS-1:0]              head_first;
  logic            [      EVENTS-1:0]              slot_current;
  logic            [      EVENTS-1:0]              slot_due;
  logic            [      EVENTS-1:0][EVENTS-1:0]  slot_same;
  logic            [      EVENTS-1:0][LANE_BYTES-1:0] slot_near;
  logic            [  LANE_BYTES-1:0]              byte_near;
  logic                                            event_due;
  logic                                            event_pop;
  logic                                            class_fifo_valid;
  logic                                            class_fifo_ready;
  logic            [CLASS_BEAT_W-1:0]              class_fifo_data;
  logic            [  LANE_BYTES:0][MARK_W-1:0]    class_in_pos;
  logic            [  LANE_BYTES:0][MARK_W-1:0]    head_pos;
  // Whole-record copy, since the FIFO keeps the byte positions
  /* verilator lint_off UNUSEDSIGNAL */
  ppk_class_beat_t                                 class_head;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Keep each byte's position, and the one after the beat, with the beat, so the scheduler's
  // compares start at the FIFO's read mux without an adder. Positions are one bit wider,
  // since a job at offset 0 starts below the first byte.
  always_comb begin
    for (int index = 0; index <= LANE_BYTES; index++) begin
      class_in_pos[index] = {1'b0, lane_track_class.pos} + MARK_W'(index);
    end
  end

  ppk_fifo #(
      .WIDTH(CLASS_POS_W + CLASS_BEAT_W),
      .DEPTH(2)
  ) u_class_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_track_class_valid),
      .in_ready (track_lane_class_ready),
      .in_data  ({class_in_pos, lane_track_class}),
      .out_valid(class_fifo_valid),
      .out_ready(class_fifo_ready),
      .out_data ({head_pos, class_fifo_data}),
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

  // Compare every event of the head beat with the job, the position and the other events
  // ahead of the pick, so that the used mask only steers a one-hot of the first event left
  always_comb begin
    // Whole-record copies, so only some fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_event_t item;
    ppk_event_t other;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LANE_BYTES-1:0] near_row;
    logic [EVENTS-1:0] same_row;
    for (int slot = 0; slot < EVENTS; slot++) begin
      item = head_event[slot];
      slot_current[slot] = job_active && (item.tag == cur_tag);
      slot_due[slot] = {1'b0, item.end_pos} < cur_next;
      for (int index = 0; index < LANE_BYTES; index++) begin
        near_row[index] = head_pos[index] <= {1'b0, item.end_pos} + MARK_W'(AHEAD);
      end
      for (int source = 0; source < EVENTS; source++) begin
        other = head_event[source];
        same_row[source] = (item.tag == other.tag) && (item.end_pos == other.end_pos);
      end
      slot_near[slot] = near_row;
      slot_same[slot] = same_row;
    end
  end

  // Gather the head beat's events that end at its lowest remaining position
  always_comb begin
    logic [EVENTS-1:0] seen;
    seen = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      head_first[slot] = head_left[slot] && (seen == '0);
      seen[slot] = head_left[slot];
    end
    event_current = 1'b0;
    event_due = 1'b0;
    byte_near = '0;
    group_mask = '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      if (head_first[slot]) begin
        event_current = slot_current[slot];
        event_due = slot_due[slot];
        byte_near = slot_near[slot];
        group_mask = head_left & slot_same[slot];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watermarks, latched per tag so a verifier running ahead is not lost

  ppk_watermark_t                                                        mark_last_q;
  logic               [     JOB_TAGS-1:0][       MARK_W-1:0]             mark_pos_q;
  logic               [     JOB_TAGS-1:0]                                mark_passed_q;
  logic               [     JOB_TAGS-1:0]                                mark_stale_q;
  logic                                                                  mark_change;
  logic               [     JOB_TAGS-1:0][       MARK_W-1:0]             mark_pos_d;
  logic                                                                  event_mark_valid_q;
  logic                                                                  event_mark_new_q;
  logic               [        TAG_W-1:0]                                event_mark_tag_q;
  logic               [        POS_W-1:0]                                event_mark_pos_q;

  // --------------------------------------------------------------------------
  // Scheduler

  logic                                                                  class_current;
  logic               [     EVENTS:0][   LANE_BYTES-1:0]                 slot_apply;
  logic               [   LANE_BYTES-1:0]                                byte_apply;
  logic               [   LANE_BYTES-1:0]                                byte_last;
  logic               [   LANE_BYTES-1:0]                                byte_pending;
  logic                                                                  mark_wait_next;
  ppk_track_advance_t                                                    advance;
  logic               [      CLASSES-1:0][   LANE_BYTES-1:0]             advance_fail;
  ppk_track_advance_t                                                    advance_q;
  logic               [      CLASSES-1:0][   LANE_BYTES-1:0]             advance_fail_q;
  logic               [        POS_W-1:0]                                track_pos_q;
  logic               [       MARK_W-1:0]                                mark_limit;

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
      end else if (done_take && (event_mark_tag_q == cur_tag)) begin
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
    if (event_mark_new_q && ({1'b0, event_mark_pos_q} > mark_pos_q[event_mark_tag_q])) begin
      mark_pos_d[event_mark_tag_q] = {1'b0, event_mark_pos_q};
    end
    if (mark_change) begin
      mark_pos_d[verify_track_watermark.tag] = verify_track_watermark.pos;
      if (event_mark_valid_q && (event_mark_tag_q == verify_track_watermark.tag) &&
          ({1'b0, event_mark_pos_q} > verify_track_watermark.pos)) begin
        mark_pos_d[verify_track_watermark.tag] = {1'b0, event_mark_pos_q};
      end
    end
    if (done_take) begin
      mark_pos_d[cur_tag] = '0;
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
        mark_passed_q[cur_tag] <= 1'b0;
        mark_stale_q[cur_tag]  <= (verify_track_watermark.tag == cur_tag);
      end
    end
  end

  assign mark_limit = mark_passed_q[cur_tag] ? NO_LIMIT : mark_pos_q[cur_tag];

  // ==========================================================================
  // Scheduler: class failures up to a few positions past the oldest event, events once
  // their position's failures are in

  assign class_current = class_fifo_valid && job_active && !done_valid &&
      (class_head.tag == cur_tag);

  // Test every byte's limits for each event of the head beat that could come first, so the
  // pick of the first event left only selects among the results. Positions are one bit
  // wider, since a job at offset 0 starts below the first byte.
  always_comb begin
    logic [LANE_BYTES-1:0] byte_below;
    logic [LANE_BYTES-1:0] near_row;
    logic [LANE_BYTES-1:0] allow_row;
    logic [LANE_BYTES-1:0] apply_row;
    logic                  open;
    for (int index = 0; index < LANE_BYTES; index++) begin
      byte_pending[index] = head_bytes[index] && (head_pos[index] >= cur_next);
      byte_below[index] = head_pos[index] < mark_limit;
    end
    for (int slot = 0; slot <= EVENTS; slot++) begin
      near_row = slot_near[slot%EVENTS];
      for (int index = 0; index < LANE_BYTES; index++) begin
        if (slot == EVENTS) begin
          allow_row[index] = byte_below[index];
        end else begin
          allow_row[index] = byte_below[index] && (!slot_current[slot%EVENTS] || near_row[index]);
        end
      end
      open = class_current;
      apply_row = '0;
      for (int index = 0; index < LANE_BYTES; index++) begin
        if (byte_pending[index]) begin
          apply_row[index] = open && allow_row[index];
          open = open && allow_row[index];
        end
      end
      slot_apply[slot] = apply_row;
    end
  end

  // Take the bytes of the first event left, and find the last byte applied
  always_comb begin
    logic [LANE_BYTES-1:0] above;
    byte_apply = head_left == '0 ? slot_apply[EVENTS] : '0;
    for (int slot = 0; slot < EVENTS; slot++) begin
      if (head_first[slot]) begin
        byte_apply = byte_apply | slot_apply[slot];
      end
    end
    above = '0;
    for (int index = LANE_BYTES - 1; index >= 0; index--) begin
      byte_last[index] = byte_apply[index] && (above == '0);
      above[index] = byte_apply[index];
    end
    beat_finished = class_current && (byte_pending == byte_apply);
  end

  // Select the new position among the bytes' own, as a one-hot mux off the apply chain
  always_comb begin
    logic [MARK_W-1:0] pos_row;
    logic [MARK_W-1:0] next_row;
    pos_row = '0;
    next_row = '0;
    for (int index = 0; index < LANE_BYTES; index++) begin
      if (byte_last[index]) begin
        pos_row = pos_row | head_pos[index];
        next_row = next_row | head_pos[index+1];
      end
    end
    advance_pos = (byte_last == '0) ? cur_base : pos_row[POS_W-1:0];
    advance_next = (byte_last == '0) ? cur_next : next_row;
  end

  assign class_fifo_ready = beat_finished;

  // Tell the lane when the head beat waits for the verifier's mark and nothing else
  always_comb begin
    logic [MARK_W-1:0] wait_pos;
    logic           wait_found;
    mark_wait_next = 1'b0;
    wait_found = 1'b0;
    for (int index = 0; index < LANE_BYTES; index++) begin
      wait_pos = head_pos[index];
      if (!wait_found && byte_pending[index] && !byte_apply[index]) begin
        wait_found = 1'b1;
        mark_wait_next = class_current && (wait_pos >= mark_limit) &&
            (!event_current || byte_near[index]);
      end
    end
  end

  // Register it off the scheduler's path, since it only feeds the lane state counters. Keep
  // it while a beat is taken, because the lane still sees its class FIFO full then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_wait <= 1'b0;
    end else if (!beat_finished) begin
      mark_wait <= mark_wait_next;
    end
  end

  // Collect the failures of the positions processed this cycle. Bit k of a class is the
  // byte k positions before the last one applied, and the beat's bytes are consecutive, so
  // each last byte gives its own fixed wiring and no age is subtracted.
  always_comb begin
    logic [   CLASSES-1:0]             byte_classes;
    logic [LANE_BYTES-1:0]             class_fail;
    logic [   CLASSES-1:0]             fail_any;
    logic [   CLASSES-1:0][POSM_W-1:0] fail_first;
    // Only the low bits of a position give the step
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        MARK_W-1:0]             byte_pos;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [               2:0]             delta_pos;
    advance_fail = '0;
    fail_any = '0;
    fail_first = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      class_fail = '0;
      for (int index = LANE_BYTES - 1; index >= 0; index--) begin
        byte_classes = head_classes[index];
        if (byte_apply[index] && !byte_classes[class_index]) begin
          fail_any[class_index] = 1'b1;
          fail_first[class_index] = POSM_W'(head_pos[index]);
        end
      end
      for (int last = 0; last < LANE_BYTES; last++) begin
        for (int age = 0; age <= last; age++) begin
          byte_classes = head_classes[last-age];
          if (byte_last[last] && byte_apply[last-age] && !byte_classes[class_index]) begin
            class_fail[age] = 1'b1;
          end
        end
      end
      advance_fail[class_index] = class_fail;
    end
    advance.valid = |byte_apply;
    advance.delta = '0;
    for (int index = 0; index < LANE_BYTES; index++) begin
      byte_pos = head_pos[index];
      delta_pos = byte_pos[2:0] - cur_base[2:0];
      if (byte_last[index]) begin
        advance.delta = advance.delta | delta_pos;
      end
    end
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
      track_pos_q <= cur_base;
    end
  end

  assign issue = event_current && event_due && match_room && !done_valid;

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

  assign advance_valid = advance.valid;
  assign beat_last = class_head.last;
  assign applied_advance = advance_q;
  assign applied_fail = advance_fail_q;
  assign applied_pos = track_pos_q;
  assign sched_idle = !event_fifo_valid && !event_head_valid_q && !class_fifo_valid;

endmodule
