// Tracker unit testbench

`timescale 1ns / 1ps

module tb_ppk_track;

  import ppk_pkg::*;

  localparam int MAXR = 128;
  localparam int MAXC = 4;
  localparam int MAXL = 64;
  localparam int MAXP = 16640;
  localparam int MAXE = 16384;
  localparam int MAXM = 4096;
  localparam int FLOWS = 2;
  localparam int CLASS_DIGIT = 0;
  localparam int CLASS_LINE = 1;
  localparam int CLASS_LOWER = 2;
  localparam int CLASS_NOT_C = 3;
  localparam int CLASS_NOT_X = 6;
  localparam int CLASS_NOT_Y = 9;
  localparam int CLASS_NOT_W = 14;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   lane_track_job_valid;
  logic                                   track_lane_job_ready;
  ppk_track_job_t                         lane_track_job;
  logic                                   lane_track_class_valid;
  logic                                   track_lane_class_ready;
  ppk_class_beat_t                        lane_track_class;
  logic                                   lane_track_ctx_valid;
  logic                                   track_lane_ctx_ready;
  ppk_ctx_beat_t                          lane_track_ctx;
  logic                                   lane_track_save_req_valid;
  logic                                   track_lane_save_req_ready;
  logic            [           TAG_W-1:0] lane_track_save_tag;
  logic                                   track_lane_save_valid;
  logic                                   lane_track_save_ready;
  ppk_ctx_beat_t                          track_lane_save;
  logic            [                 7:0] track_lane_save_count;
  logic                                   track_lane_save_decided;
  logic                                   track_lane_save_dropped;
  logic                                   track_lane_done_valid;
  logic                                   lane_track_done_ready;
  ppk_track_done_t                        track_lane_done;
  logic            [EVENTS_PER_CYCLE-1:0] verify_track_event_valid;
  logic                                   track_verify_event_ready;
  ppk_event_t      [EVENTS_PER_CYCLE-1:0] verify_track_event;
  ppk_watermark_t                         verify_track_watermark;
  logic                                   track_result_match_valid;
  logic                                   result_track_match_ready;
  ppk_match_group_t                       track_result_match;
  logic                                   track_csr_idle;

  // Rules
  int                                     rule_count;
  int                                     rule_comps                [ MAXR];
  int                                     lit_len                   [ MAXR] [MAXC];
  bit                                     lit_approx                [ MAXR] [MAXC];
  byte                                    lit_byte                  [ MAXR] [MAXC] [MAXL];
  int                                     link_min                  [ MAXR] [MAXC];
  int                                     link_max                  [ MAXR] [MAXC];
  bit                                     link_class_en             [ MAXR] [MAXC];
  int                                     link_class                [ MAXR] [MAXC];
  int                                     link_form                 [ MAXR] [MAXC];
  int                                     anchor_offset             [ MAXR] [MAXC];
  int                                     anchor_depth              [ MAXR] [MAXC];
  int                                     anchor_within             [ MAXR] [MAXC];

  // Flows, byte i at stream offset base + i
  byte                                    flow_byte                 [FLOWS] [MAXP];
  int                                     flow_base                 [FLOWS];
  int                                     flow_len                  [FLOWS];

  // Brute-force reach of each component
  bit                                     reach                     [ MAXC] [MAXP];

  // Events of the job being driven
  int                                     event_total;
  int                                     event_end                 [ MAXE];
  int                                     event_rule                [ MAXE];
  int                                     event_comp                [ MAXE];
  int                                     event_mask                [ MAXE];

  // Expected and received matches
  int                                     expect_total;
  int                                     expect_rule               [ MAXM];
  int                                     expect_end                [ MAXM];
  int                                     got_total;
  int                                     got_rule                  [ MAXM];
  int                                     got_end                   [ MAXM];
  int                                     got_order_bad;

  // Saved context beats
  int                                     saved_total;
  ppk_ctx_beat_t                          saved_beat                [   32];
  int                                     saved_count;
  bit                                     saved_dropped;
  ppk_ctx_beat_t                          band_context              [   32];
  ppk_ctx_beat_t                          gate_context              [   32];
  int                                     gate_total;
  int                                     drop_total;

  // Last job run whose save has not been asked for
  bit                                     unsaved_valid;
  int                                     unsaved_tag;

  // Context beat offered in the cycle that the next job is taken
  bit                                     start_beat_valid;
  ppk_ctx_beat_t                          start_beat;
  bit                                     start_beat_met;

  ppk_track_done_t                        done_seen;
  int                                     passed;
  int                                     failed;
  int                                     match_ready_pct;
  int                                     stall_pct;
  bit                                     mark_lag;
  bit                                     event_beat_full;

  ppk_track #(
      .LANE_INDEX(0)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lane_track_job_valid     (lane_track_job_valid),
      .track_lane_job_ready     (track_lane_job_ready),
      .lane_track_job           (lane_track_job),
      .lane_track_class_valid   (lane_track_class_valid),
      .track_lane_class_ready   (track_lane_class_ready),
      .lane_track_class         (lane_track_class),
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
      .track_lane_save_decided  (track_lane_save_decided),
      .track_lane_save_dropped  (track_lane_save_dropped),
      .track_lane_done_valid    (track_lane_done_valid),
      .lane_track_done_ready    (lane_track_done_ready),
      .track_lane_done          (track_lane_done),
      .verify_track_event_valid (verify_track_event_valid),
      .track_verify_event_ready (track_verify_event_ready),
      .verify_track_event       (verify_track_event),
      .verify_track_watermark   (verify_track_watermark),
      .track_result_match_valid (track_result_match_valid),
      .result_track_match_ready (result_track_match_ready),
      .track_result_match       (track_result_match),
      .track_csr_idle           (track_csr_idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Byte classes and literals

  function automatic bit [15:0] class_of(input byte value);
    bit [15:0] bits;
    bits = '1;
    bits[CLASS_DIGIT] = (value >= "0") && (value <= "9");
    bits[CLASS_LINE] = (value != 8'h0d) && (value != 8'h0a);
    bits[CLASS_LOWER] = (value >= "a") && (value <= "z");
    bits[CLASS_NOT_C] = (value != "c");
    bits[CLASS_NOT_X] = (value != "x");
    bits[CLASS_NOT_Y] = (value != "y");
    bits[CLASS_NOT_W] = (value != "w");
    return bits;
  endfunction

  function automatic bit has_class(input int flow, input int index, input int class_id);
    bit [15:0] bits;
    bits = class_of(flow_byte[flow][index]);
    return bits[class_id];
  endfunction

  // Edit distance at most one between payload [start, end] and the literal
  function automatic bit within_one(input int flow, input int rule, input int comp, input int start,
                                    input int stop);
    int size;
    int length;
    int diff;
    int i;
    int j;
    bit skipped;
    length = lit_len[rule][comp];
    size   = stop - start + 1;
    if (start < 0 || size < 1) return 0;
    if (size == length) begin
      diff = 0;
      for (i = 0; i < length; i++) begin
        if (flow_byte[flow][start+i] != lit_byte[rule][comp][i]) diff++;
      end
      return diff <= (lit_approx[rule][comp] ? 1 : 0);
    end
    if (!lit_approx[rule][comp]) return 0;
    if (size != length + 1 && size != length - 1) return 0;
    i = 0;
    j = 0;
    skipped = 0;
    while (i < size && j < length) begin
      if (flow_byte[flow][start+i] == lit_byte[rule][comp][j]) begin
        i++;
        j++;
      end else begin
        if (skipped) return 0;
        skipped = 1;
        if (size > length) i++;
        else j++;
      end
    end
    return 1;
  endfunction

  function automatic int start_back(input int rule, input int comp, input int variant);
    return lit_len[rule][comp] - 2 + variant;
  endfunction

  function automatic int end_mask(input int flow, input int rule, input int comp, input int stop);
    int mask;
    mask = 0;
    for (int variant = 0; variant < 3; variant++) begin
      if (variant != 1 && !lit_approx[rule][comp]) continue;
      if (lit_len[rule][comp] - 1 + variant < 1) continue;
      if (within_one(flow, rule, comp, stop - start_back(rule, comp, variant), stop)) begin
        mask |= 1 << variant;
      end
    end
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Rule building

  task automatic rules_clear();
    rule_count = 0;
  endtask

  task automatic rule_add(input int comps);
    rule_comps[rule_count] = comps;
    for (int comp = 0; comp < MAXC; comp++) begin
      lit_len[rule_count][comp] = 0;
      lit_approx[rule_count][comp] = 0;
      link_min[rule_count][comp] = 0;
      link_max[rule_count][comp] = 0;
      link_class_en[rule_count][comp] = 0;
      link_class[rule_count][comp] = 0;
      link_form[rule_count][comp] = int'(FORM_BITMAP);
      anchor_offset[rule_count][comp] = 0;
      anchor_depth[rule_count][comp] = 0;
      anchor_within[rule_count][comp] = 0;
    end
    rule_count++;
  endtask

  // Set component k of the newest rule and the link into it
  task automatic comp_set(input int comp, input string text, input bit approx, input int gap_min,
                          input int gap_max, input int form, input bit class_en,
                          input int class_id);
    int rule;
    rule = rule_count - 1;
    lit_len[rule][comp] = text.len();
    lit_approx[rule][comp] = approx;
    for (int i = 0; i < text.len(); i++) lit_byte[rule][comp][i] = text[i];
    link_min[rule][comp] = gap_min;
    link_max[rule][comp] = gap_max;
    link_form[rule][comp] = form;
    link_class_en[rule][comp] = class_en;
    link_class[rule][comp] = class_id;
  endtask

  function automatic int longest(input int rule, input int comp);
    return lit_len[rule][comp] + (lit_approx[rule][comp] ? 1 : 0);
  endfunction

  function automatic ppk_comp_rec_t make_record(input int rule, input int comp);
    ppk_comp_rec_t rec;
    int            width;
    int            limit;
    rec = '0;
    rec.rule = RULE_W'(rule);
    rec.comp = COMP_W'(comp);
    rec.last = (comp == rule_comps[rule] - 1);
    if (comp > 0) begin
      rec.form_in = ppk_form_e'(link_form[rule][comp]);
      rec.gap_min_in = GAP_W'(link_min[rule][comp]);
      rec.gap_max_in = GAP_W'(link_max[rule][comp]);
      rec.class_in = CLASS_W'(link_class[rule][comp]);
      rec.class_en_in = link_class_en[rule][comp];
    end
    if (comp + 1 < rule_comps[rule]) begin
      rec.form_out = ppk_form_e'(link_form[rule][comp+1]);
      rec.horizon_out = HORIZON_W'(link_max[rule][comp+1] + longest(rule, comp + 1));
      width = link_max[rule][comp+1] - link_min[rule][comp+1];
      rec.class_out = 4'(link_class[rule][comp+1]);
      rec.class_en_out = link_class_en[rule][comp+1];
      rec.gap_span_out = GAP_W'(width);
      rec.gap_min_out = GAP_W'(link_min[rule][comp+1]);
    end
    rec.offset_start = ANCHOR_W'(anchor_offset[rule][comp]);
    limit = 0;
    if (anchor_depth[rule][comp] != 0) limit = anchor_offset[rule][comp] + anchor_depth[rule][comp];
    if (anchor_within[rule][comp] != 0 && (limit == 0 || anchor_within[rule][comp] < limit))
      limit = anchor_within[rule][comp];
    rec.end_limit = END_LIMIT_W'(limit);
    return rec;
  endfunction

  // --------------------------------------------------------------------------
  // Reference: every component's reachable ends over the whole flow

  task automatic compute_reach(input int flow, input int rule);
    int start;
    int stop_abs;
    int start_abs;
    int low;
    int high;
    bit ok;
    bit clean;
    int mask;
    for (int comp = 0; comp < rule_comps[rule]; comp++) begin
      for (int stop = 0; stop < flow_len[flow]; stop++) begin
        reach[comp][stop] = 0;
        mask = end_mask(flow, rule, comp, stop);
        for (int variant = 0; variant < 3 && !reach[comp][stop]; variant++) begin
          if (!mask[variant]) continue;
          start = stop - start_back(rule, comp, variant);
          start_abs = flow_base[flow] + start;
          stop_abs = flow_base[flow] + stop;
          if (start_abs < anchor_offset[rule][comp]) continue;
          if (anchor_depth[rule][comp] != 0 &&
              stop_abs > anchor_offset[rule][comp] + anchor_depth[rule][comp] - 1)
            continue;
          if (anchor_within[rule][comp] != 0 && stop_abs > anchor_within[rule][comp] - 1) continue;
          if (comp == 0) begin
            reach[comp][stop] = 1;
            continue;
          end
          low  = start - 1 - link_max[rule][comp];
          high = start - 1 - link_min[rule][comp];
          if (low < 0) low = 0;
          ok = 0;
          for (int prior = high; prior >= low && !ok; prior--) begin
            if (!reach[comp-1][prior]) continue;
            clean = 1;
            if (link_class_en[rule][comp]) begin
              for (int gap = prior + 1; gap < start; gap++) begin
                if (!has_class(flow, gap, link_class[rule][comp])) clean = 0;
              end
            end
            ok = clean;
          end
          reach[comp][stop] = ok;
        end
      end
    end
  endtask

  task automatic build_job(input int flow, input int first, input int last);
    int mask;
    expect_total = 0;
    event_total  = 0;
    for (int rule = 0; rule < rule_count; rule++) begin
      compute_reach(flow, rule);
      for (int stop = first; stop <= last; stop++) begin
        if (reach[rule_comps[rule]-1][stop]) begin
          expect_rule[expect_total] = rule;
          expect_end[expect_total]  = flow_base[flow] + stop;
          expect_total++;
        end
      end
    end
    for (int stop = first; stop <= last; stop++) begin
      for (int rule = 0; rule < rule_count; rule++) begin
        for (int comp = 0; comp < rule_comps[rule]; comp++) begin
          mask = end_mask(flow, rule, comp, stop);
          if (mask != 0) begin
            event_end[event_total]  = stop;
            event_rule[event_total] = rule;
            event_comp[event_total] = comp;
            event_mask[event_total] = mask;
            event_total++;
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Drivers

  task automatic idle_cycles();
    while ($urandom_range(99) < stall_pct) @(negedge clk);
  endtask

  task automatic send_classes(input int tag, input int flow, input int first, input int last,
                              input bit empty_last);
    ppk_class_beat_t                               beat;
    int                                            index;
    logic            [LANE_BYTES-1:0]              valid_bits;
    logic            [LANE_BYTES-1:0][CLASSES-1:0] class_bits;
    for (int base = first; base <= last; base += LANE_BYTES) begin
      idle_cycles();
      beat = '0;
      beat.tag = TAG_W'(tag);
      beat.pos = POS_W'(flow_base[flow] + base);
      valid_bits = '0;
      class_bits = '0;
      for (int lane = 0; lane < LANE_BYTES; lane++) begin
        index = base + lane;
        if (index <= last) begin
          valid_bits[lane] = 1'b1;
          class_bits[lane] = class_of(flow_byte[flow][index]);
        end
      end
      beat.valid = valid_bits;
      beat.classes = class_bits;
      beat.last = (base + LANE_BYTES > last) && !empty_last;
      lane_track_class = beat;
      lane_track_class_valid = 1'b1;
      @(posedge clk);
      while (!track_lane_class_ready) @(posedge clk);
      @(negedge clk);
      lane_track_class_valid = 1'b0;
    end
    if (empty_last) begin
      beat = '0;
      beat.tag = TAG_W'(tag);
      beat.pos = POS_W'(flow_base[flow] + last + 1);
      beat.last = 1'b1;
      lane_track_class = beat;
      lane_track_class_valid = 1'b1;
      @(posedge clk);
      while (!track_lane_class_ready) @(posedge clk);
      @(negedge clk);
      lane_track_class_valid = 1'b0;
    end
  endtask

  task automatic send_events(input int tag, input int flow, input int last);
    int         next;
    int         size;
    ppk_event_t item;
    next = 0;
    while (next < event_total) begin
      idle_cycles();
      if (mark_lag) size = 1;
      else if (event_beat_full) size = EVENTS_PER_CYCLE;
      else size = $urandom_range(EVENTS_PER_CYCLE, 1);
      verify_track_event_valid = '0;
      for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
        item = '0;
        if (slot < size && next < event_total) begin
          item.tag = TAG_W'(tag);
          item.end_pos = POS_W'(flow_base[flow] + event_end[next]);
          item.lit_len = LIT_LEN_W'(lit_len[event_rule[next]][event_comp[next]]);
          item.len_mask = 3'(event_mask[next]);
          item.rec = make_record(event_rule[next], event_comp[next]);
          verify_track_event_valid[slot] = 1'b1;
          next++;
        end
        verify_track_event[slot] = item;
      end
      @(posedge clk);
      while (!track_verify_event_ready) @(posedge clk);
      @(negedge clk);
      verify_track_event_valid = '0;
      if (!mark_lag) begin
        verify_track_watermark.tag = TAG_W'(tag);
        verify_track_watermark.pos = POS_W'(flow_base[flow] +
                                            ((next < event_total) ? event_end[next] : last + 1));
      end
    end
    verify_track_watermark.tag = TAG_W'(tag);
    verify_track_watermark.pos = POS_W'(flow_base[flow] + last + 1);
  endtask

  // Take matches with random back-pressure
  always @(negedge clk) begin
    result_track_match_ready <= ($urandom_range(99) < match_ready_pct);
  end

  // Unpack each group in slot order; a group without a match counts as out of order
  always @(posedge clk) begin
    logic [EVENTS_PER_CYCLE-1:0] valid;
    logic [EVENTS_PER_CYCLE-1:0][RULE_W-1:0] rules;
    valid = track_result_match.valid;
    rules = track_result_match.rule;
    if (rst_n && track_result_match_valid && result_track_match_ready) begin
      if (valid == '0) begin
        got_order_bad++;
      end
      for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
        if (valid[slot]) begin
          if (got_total > 0 && track_result_match.end_pos < POS_W'(got_end[got_total-1])) begin
            got_order_bad++;
          end
          got_rule[got_total] = int'(rules[slot]);
          got_end[got_total]  = int'(track_result_match.end_pos);
          got_total++;
        end
      end
    end
  end

  // Count the restore beats that found no free entry
  always @(posedge clk) begin
    if (rst_n && dut.load_drop) drop_total++;
  end

  // Run one job and check its matches and flags
  task automatic run_job(input string name, input int tag, input int start, input int flow,
                         input int first, input int last, input bit check_matches,
                         input int want_retrigger, input int want_overflow);
    bit ok;
    bit found;
    bit taken;
    build_job(flow, first, last);
    got_total = 0;
    got_order_bad = 0;
    lane_track_job.tag = TAG_W'(tag);
    lane_track_job.slot = '0;
    lane_track_job.start_pos = POS_W'(flow_base[flow] + first);
    lane_track_job.start = ppk_track_start_e'(start);
    taken = 1'b0;
    fork
      begin
        if (start_beat_valid) begin
          while (!track_lane_job_ready) @(negedge clk);
          lane_track_ctx = start_beat;
          lane_track_ctx_valid = 1'b1;
          #1;
          start_beat_met = dut.u_class.restore_valid;
        end
        lane_track_job_valid = 1'b1;
        if (start_beat_valid) begin
          #1;
          start_beat_met = start_beat_met && dut.u_class.start_valid;
        end
        @(posedge clk);
        while (!track_lane_job_ready) @(posedge clk);
        @(negedge clk);
        lane_track_job_valid = 1'b0;
        taken = 1'b1;
        if (start_beat_valid) begin
          lane_track_ctx_valid = 1'b0;
          start_beat_valid = 1'b0;
        end
        fork
          send_classes(tag, flow, first, last, $urandom_range(3) == 0);
          send_events(tag, flow, last);
        join
        while (!track_lane_done_valid) @(negedge clk);
        repeat ($urandom_range(3)) @(negedge clk);
        lane_track_done_ready = 1'b1;
        done_seen = track_lane_done;
        @(negedge clk);
        lane_track_done_ready = 1'b0;
      end

      // Save the job before alongside, as the lane saves every job, unless the case has asked
      // for that save itself by the time the job is taken. The tracker counts a job before on
      // the same tag as the job's own, and refuses its save until the job ends.
      begin
        wait (taken);
        if (unsaved_valid && (unsaved_tag != tag)) begin
          unsaved_valid = 1'b0;
          discard_save(unsaved_tag);
        end
      end
    join
    unsaved_valid = 1'b1;
    unsaved_tag = tag;

    ok = 1;
    if (want_overflow < 0 && done_seen.status[ST_OVERFLOW]) begin
      check_matches = 0;
      $display("  overflow flagged, matches not compared");
    end
    if (check_matches) begin
      if (got_total != expect_total) ok = 0;
      for (int i = 0; i < expect_total && ok; i++) begin
        found = 0;
        for (int j = 0; j < got_total; j++) begin
          if (got_rule[j] == expect_rule[i] && got_end[j] == expect_end[i]) found = 1;
        end
        if (!found) ok = 0;
      end
      if (got_order_bad != 0) ok = 0;
    end
    if (done_seen.tag != TAG_W'(tag)) ok = 0;
    if (want_retrigger >= 0 && done_seen.status[ST_RETRIGGER] != want_retrigger[0]) ok = 0;
    if (want_overflow >= 0 && done_seen.status[ST_OVERFLOW] != want_overflow[0]) ok = 0;
    if (ok) begin
      passed++;
      $display("PASS %s: %0d matches, %0d events, status %h", name, got_total, event_total,
               done_seen.status);
    end else begin
      failed++;
      $display("FAIL %s: got %0d matches, expected %0d, status %h", name, got_total, expect_total,
               done_seen.status);
      for (int i = 0; i < expect_total && i < 12; i++)
      $display("  expected rule %0d end %0d", expect_rule[i], expect_end[i]);
      for (int i = 0; i < got_total && i < 12; i++)
      $display("  got      rule %0d end %0d", got_rule[i], got_end[i]);
    end
  endtask

  task automatic save_job(input int tag);
    if (unsaved_valid && (unsaved_tag == tag)) unsaved_valid = 1'b0;
    lane_track_save_tag = TAG_W'(tag);
    lane_track_save_req_valid = 1'b1;
    @(posedge clk);
    while (!track_lane_save_req_ready) @(posedge clk);
    @(negedge clk);
    lane_track_save_req_valid = 1'b0;
    saved_total = 0;
    lane_track_save_ready = 1'b1;
    forever begin
      @(posedge clk);
      if (track_lane_save_valid) begin
        saved_beat[saved_total] = track_lane_save;
        saved_count = int'(track_lane_save_count);
        saved_dropped = track_lane_save_dropped;
        saved_total++;
        if (track_lane_save.last) break;
      end
    end
    @(negedge clk);
    lane_track_save_ready = 1'b0;
  endtask

  // Save a job whose context the case does not read
  task automatic discard_save(input int tag);
    lane_track_save_tag = TAG_W'(tag);
    lane_track_save_req_valid = 1'b1;
    @(posedge clk);
    while (!track_lane_save_req_ready) @(posedge clk);
    @(negedge clk);
    lane_track_save_req_valid = 1'b0;
    lane_track_save_ready = 1'b1;
    do @(posedge clk); while (!(track_lane_save_valid && track_lane_save.last));
    @(negedge clk);
    lane_track_save_ready = 1'b0;
  endtask

  task automatic restore_job(input int tag);
    for (int i = 0; i < saved_total; i++) begin
      idle_cycles();
      lane_track_ctx = saved_beat[i];
      lane_track_ctx.tag = TAG_W'(tag);
      lane_track_ctx_valid = 1'b1;
      @(posedge clk);
      while (!track_lane_ctx_ready) @(posedge clk);
      @(negedge clk);
      lane_track_ctx_valid = 1'b0;
    end
  endtask

  // Restore every saved beat but one, under another tag
  task automatic restore_except(input int tag, input int skip);
    for (int i = 0; i < saved_total; i++) begin
      if (i == skip) continue;
      lane_track_ctx = saved_beat[i];
      lane_track_ctx.tag = TAG_W'(tag);
      lane_track_ctx_valid = 1'b1;
      @(posedge clk);
      while (!track_lane_ctx_ready) @(posedge clk);
      @(negedge clk);
      lane_track_ctx_valid = 1'b0;
    end
  endtask

  // Offer one saved beat in the cycle of the job's nth advance
  task automatic restore_at_advance(input int tag, input int index, input int nth, output bit met);
    int seen;
    seen = 0;
    while (seen < nth) begin
      @(negedge clk);
      if (dut.u_class.advance_valid) seen++;
    end
    lane_track_ctx = saved_beat[index];
    lane_track_ctx.tag = TAG_W'(tag);
    lane_track_ctx_valid = 1'b1;
    #1;
    met = dut.u_class.restore_valid && dut.u_class.restore_current;
    @(negedge clk);
    lane_track_ctx_valid = 1'b0;
  endtask

  // Offer one saved beat once the job has applied a number of positions after its start
  task automatic restore_after_positions(input int tag, input int index, input int start_pos,
                                         input int positions, output int shift, output bit met);
    do @(negedge clk); while (int'(dut.track_pos) - start_pos + 1 < positions);
    lane_track_ctx = saved_beat[index];
    lane_track_ctx.tag = TAG_W'(tag);
    lane_track_ctx_valid = 1'b1;
    #1;
    shift = int'(dut.track_pos) - start_pos + 1;
    met = dut.u_class.restore_valid && dut.u_class.restore_current;
    @(negedge clk);
    lane_track_ctx_valid = 1'b0;
  endtask

  // Compare the saved class failure beats with the flow's bytes before the job end
  task automatic check_saved_fail(input string name, input int flow, input int last);
    bit            ok;
    bit            want;
    int            index;
    ppk_ctx_beat_t beat;
    logic [WORD_W-1:0] word;
    ok = (saved_total >= 4);
    for (int class_id = 0; class_id < 16 && ok; class_id++) begin
      beat = saved_beat[class_id/4];
      word = beat.data;
      if (beat.index != CTX_BEAT_W'(CTX_FAIL_BEAT + class_id / 4)) ok = 0;
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        index = last + 1 - 64 + bit_index;
        want = (index >= 0) && !has_class(flow, index, class_id);
        if (word[64*(class_id%4)+bit_index] != want) ok = 0;
      end
    end
    check(name, ok);
  endtask

  // Save with the output held for a number of cycles after the request is taken
  task automatic save_job_held(input int tag, input int hold);
    if (unsaved_valid && (unsaved_tag == tag)) unsaved_valid = 1'b0;
    lane_track_save_tag = TAG_W'(tag);
    lane_track_save_req_valid = 1'b1;
    @(posedge clk);
    while (!track_lane_save_req_ready) @(posedge clk);
    @(negedge clk);
    lane_track_save_req_valid = 1'b0;
    saved_total = 0;
    repeat (hold) @(negedge clk);
    lane_track_save_ready = 1'b1;
    forever begin
      @(posedge clk);
      if (track_lane_save_valid) begin
        saved_beat[saved_total] = track_lane_save;
        saved_count = int'(track_lane_save_count);
        saved_dropped = track_lane_save_dropped;
        saved_total++;
        if (track_lane_save.last) break;
      end
    end
    @(negedge clk);
    lane_track_save_ready = 1'b0;
  endtask

  task automatic set_flow(input int flow, input int base, input string text);
    flow_base[flow] = base;
    flow_len[flow]  = text.len();
    for (int i = 0; i < text.len(); i++) flow_byte[flow][i] = text[i];
  endtask

  task automatic check(input string name, input bit condition);
    if (condition) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests

  task automatic test_paper();
    int forms[2];
    string tags[2];
    forms[0] = int'(FORM_COUNTER);
    forms[1] = int'(FORM_BITMAP);
    tags[0]  = "counter";
    tags[1]  = "bitmap";
    for (int i = 0; i < 2; i++) begin
      rules_clear();
      rule_add(2);
      comp_set(0, "ababa", 0, 0, 0, 0, 0, 0);
      comp_set(1, "cde", 0, 0, 0, forms[i], 0, 0);
      set_flow(0, 100, "abababacde");
      run_job({"ababa then cde, ", tags[i]}, 1, TRACK_CLEAR, 0, 0, 9, i == 1, i == 0, 0);
      rules_clear();
      rule_add(2);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      comp_set(1, "cde", 0, 1, 1, forms[i], 0, 0);
      set_flow(0, 200, "ababacde");
      run_job({"ab then cde, ", tags[i]}, 2, TRACK_CLEAR, 0, 0, 7, i == 1, i == 0, 0);
    end
  endtask

  task automatic test_classes();
    string text;
    for (int form = 0; form < 3; form++) begin
      rules_clear();
      rule_add(2);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      comp_set(1, "cd", 0, 0, 4, form, 1, CLASS_DIGIT);
      set_flow(0, 300, "ab12cd xab12c4cd ab1x2cd");
      run_job($sformatf("DR-01 form %0d", form), 3, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
      rules_clear();
      rule_add(2);
      comp_set(0, "GET", 0, 0, 0, 0, 0, 0);
      comp_set(1, "\r\n", 0, 0, 20, form, 1, CLASS_LINE);
      text = "GET abc\r\n";
      for (int i = 0; i < 24; i++) text = {text, "."};
      text = {text, "GET \r\n\r\n"};
      for (int i = 0; i < 24; i++) text = {text, "."};
      text = {text, "GETx\n\r\n"};
      set_flow(0, 400, text);
      run_job($sformatf("class excludes next literal, form %0d", form), 4, TRACK_CLEAR, 0, 0,
              flow_len[0] - 1, 1, 0, 0);
    end
  endtask

  task automatic test_bitmap_limit();
    string text;
    rules_clear();
    rule_add(2);
    comp_set(0, "abc", 0, 0, 0, 0, 0, 0);
    comp_set(1, "xyz", 0, 0, 60, int'(FORM_BITMAP), 0, 0);
    rule_add(2);
    comp_set(0, "abc", 0, 0, 0, 0, 0, 0);
    comp_set(1, "xyz", 0, 0, 61, int'(FORM_INTERVAL), 0, 0);
    text = "abc";
    for (int i = 0; i < 60; i++) text = {text, "."};
    text = {text, "xyz", "abc"};
    for (int i = 0; i < 61; i++) text = {text, "."};
    text = {text, "xyz"};
    set_flow(0, 16300, text);
    run_job("DR-02 bitmap limit and one past", 5, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
  endtask

  task automatic test_approx();
    for (int form = 0; form < 3; form++) begin
      rules_clear();
      rule_add(2);
      comp_set(0, "GET ", 0, 0, 0, 0, 0, 0);
      comp_set(1, "abcd", 1, 0, 0, form, 0, 0);
      rule_add(2);
      comp_set(0, "GE", 0, 0, 0, 0, 0, 0);
      comp_set(1, "abcd", 1, 0, 0, form, 0, 0);
      set_flow(0, 500, "GET acd GET xabcd GETacd ");
      run_job($sformatf("DR-04 form %0d", form), 6, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    end
  endtask

  task automatic test_digits();
    string text;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 10, 100, int'(FORM_INTERVAL), 1, CLASS_DIGIT);
    text = "ab123ab4567x";
    for (int i = 0; i < 8; i++) text = {text, "1"};
    text = {text, "cd ab"};
    for (int i = 0; i < 12; i++) text = {text, "5"};
    text = {text, "cd"};
    set_flow(0, 600, text);
    run_job("gap of digits with a non-digit, intervals", 7, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1,
            0, 0);
    link_form[0][1] = int'(FORM_COUNTER);
    run_job("gap of digits with a non-digit, counter", 7, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 0, 0,
            0);
  endtask

  task automatic test_anchors();
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 3, int'(FORM_BITMAP), 0, 0);
    anchor_offset[0][0] = 704;
    rule_add(1);
    comp_set(0, "cd", 0, 0, 0, 0, 0, 0);
    anchor_offset[1][0] = 702;
    anchor_depth[1][0]  = 8;
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 3, int'(FORM_INTERVAL), 0, 0);
    anchor_within[2][1] = 712;
    set_flow(0, 700, "abcdabcd.abcd.abcd.abcd");
    run_job("anchors", 8, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
  endtask

  task automatic test_same_position();
    rules_clear();
    rule_add(3);
    comp_set(0, "a", 0, 0, 0, 0, 0, 0);
    comp_set(1, "a", 0, 0, 2, int'(FORM_BITMAP), 0, 0);
    comp_set(2, "a", 0, 0, 2, int'(FORM_INTERVAL), 1, CLASS_NOT_C);
    rule_add(2);
    comp_set(0, "ac", 0, 0, 0, 0, 0, 0);
    comp_set(1, "ca", 0, 0, 5, int'(FORM_INTERVAL), 1, CLASS_NOT_C);
    set_flow(0, 800, "aaacaaca acaca aaaa");
    run_job("events and failures at one position", 9, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
  endtask

  task automatic test_stream_start();
    for (int form = 0; form < 3; form++) begin
      rules_clear();
      rule_add(1);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      rule_add(2);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      comp_set(1, "cd", 0, 0, 4, form, 1, CLASS_DIGIT);
      set_flow(0, 0, "ab1cd xab12cd ab123456cd");
      run_job($sformatf("job at stream offset 0, form %0d", form), 14, TRACK_CLEAR, 0, 0,
              flow_len[0] - 1, 1, 0, 0);
    end
  endtask

  // Hold the watermark back until the last event is taken, so the event FIFO fills
  task automatic test_lagging_mark();
    string text;
    rules_clear();
    rule_add(1);
    comp_set(0, "q", 0, 0, 0, 0, 0, 0);
    rule_add(1);
    comp_set(0, "qq", 0, 0, 0, 0, 0, 0);
    rule_add(2);
    comp_set(0, "q", 0, 0, 0, 0, 0, 0);
    comp_set(1, "qq", 0, 0, 3, int'(FORM_INTERVAL), 0, 0);
    text = "";
    for (int i = 0; i < 40; i++) text = {text, "q"};
    set_flow(0, 1200, text);
    mark_lag = 1;
    run_job("watermark behind the events", 15, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    mark_lag = 0;
  endtask

  task automatic test_interval_overflow();
    string text;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "zz", 0, 50, 51, int'(FORM_INTERVAL), 0, 0);
    text = "ab...ab...ab...ab...";
    set_flow(0, 900, text);
    run_job("four intervals fit", 10, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    text = "ab...ab...ab...ab...ab...";
    set_flow(0, 1000, text);
    run_job("fifth interval overflows", 11, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 0, 0, 1);
  endtask

  // Keep to eight events a position, within the ruleset limit of twelve
  task automatic test_table_overflow();
    int    rules;
    string text;
    string letters;
    string lower;
    letters = "ABCDEFGHIJKLMNOP";
    lower = "abcdefghijklmnop";
    rules = TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE - 4;
    text = "..";
    text = {text, letters};
    text = {text, "..", lower};
    set_flow(0, 1100, text);
    rules_clear();
    for (int rule = 0; rule < rules; rule++) begin
      rule_add(2);
      comp_set(0, letters.substr(rule / 8, rule / 8), 0, 0, 0, 0, 0, 0);
      comp_set(1, lower.substr(rule / 8, rule / 8), 0, 0, 100, int'(FORM_INTERVAL), 0, 0);
    end
    run_job("table within capacity", 12, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    rules_clear();
    for (int rule = 0; rule < TRACK_ENTRIES; rule++) begin
      rule_add(2);
      comp_set(0, letters.substr(rule / 8, rule / 8), 0, 0, 0, 0, 0, 0);
      comp_set(1, lower.substr(rule / 8, rule / 8), 0, 0, 100, int'(FORM_INTERVAL), 0, 0);
    end
    run_job("table overflow", 13, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 0, 0, 1);

    // Free the full table with the job's save, as the lane does, so later jobs start with room
    save_job(13);
  endtask

  task automatic test_save_restore();
    string text_a;
    string text_b;
    int    split;
    ppk_ctx_beat_t final_beat;
    ppk_ctx_beat_t first_beat;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 30, int'(FORM_BITMAP), 1, CLASS_LOWER);
    rule_add(2);
    comp_set(0, "ef", 0, 0, 0, 0, 0, 0);
    comp_set(1, "gh", 0, 20, 300, int'(FORM_INTERVAL), 1, CLASS_NOT_C);
    rule_add(2);
    comp_set(0, "ij", 0, 0, 0, 0, 0, 0);
    comp_set(1, "kl", 0, 0, 50, int'(FORM_COUNTER), 1, CLASS_LOWER);
    rule_add(3);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "ab", 0, 0, 40, int'(FORM_BITMAP), 0, 0);
    comp_set(2, "cd", 0, 0, 40, int'(FORM_INTERVAL), 0, 0);
    text_a = "xx ef abxyz ij abq xxcxx ef abzz";
    split  = text_a.len();
    text_a = {text_a, "ppcdxx ab1 cd kl "};
    for (int i = 0; i < 10; i++) text_a = {text_a, "zzzz"};
    text_a = {text_a, "gh ab cd ef", "c", "gh"};
    text_b = "ab cd ef gh ij kl abab cd";
    set_flow(0, 16370, text_a);
    set_flow(1, 50, text_b);
    run_job("flow A before the switch", 1, TRACK_CLEAR, 0, 0, split - 1, 1, 0, 0);
    save_job(1);
    final_beat = saved_beat[saved_total-1];
    first_beat = saved_beat[0];
    check($sformatf("save of flow A: %0d beats, %0d entries", saved_total, saved_count),
          saved_total == 4 + saved_count && saved_count > 0 && !saved_dropped &&
          final_beat.last && first_beat.index == CTX_BEAT_W'(CTX_FAIL_BEAT));
    fork
      run_job("flow B during restore", 2, TRACK_CLEAR, 1, 0, flow_len[1] - 1, 1, 0, 0);
      restore_job(3);
    join
    fork
      run_job("flow A after the switch", 3, TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
      begin
        save_job(2);
      end
    join
    save_job(3);
    check("entries released after the saves", 1);
  endtask

  // Groups issued in consecutive cycles, each needing the ends of the one or two before it
  task automatic test_back_to_back();
    string text;
    int    saved_stall;
    int    saved_ready;
    rules_clear();
    rule_add(3);
    comp_set(0, "a", 0, 0, 0, 0, 0, 0);
    comp_set(1, "b", 0, 0, 0, int'(FORM_BITMAP), 0, 0);
    comp_set(2, "c", 0, 0, 0, int'(FORM_INTERVAL), 0, 0);
    rule_add(2);
    comp_set(0, "a", 0, 0, 0, 0, 0, 0);
    comp_set(1, "c", 0, 1, 1, int'(FORM_INTERVAL), 0, 0);
    rule_add(2);
    comp_set(0, "b", 0, 0, 0, 0, 0, 0);
    comp_set(1, "a", 0, 0, 2, int'(FORM_BITMAP), 1, CLASS_NOT_C);
    rule_add(3);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "c", 0, 0, 0, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    comp_set(2, "a", 0, 0, 1, int'(FORM_COUNTER), 0, 0);
    rule_add(2);
    comp_set(0, "c", 0, 0, 0, 0, 0, 0);
    comp_set(1, "b", 0, 0, 3, int'(FORM_INTERVAL), 1, CLASS_NOT_C);
    text = "abcabcacbabca bcbacab cabcbbacabcab";
    set_flow(0, 2000, text);
    saved_stall = stall_pct;
    saved_ready = match_ready_pct;
    stall_pct = 0;
    match_ready_pct = 100;
    run_job("back-to-back groups, no stalls", 16, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    stall_pct = saved_stall;
    match_ready_pct = saved_ready;
    run_job("back-to-back groups, random stalls", 16, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
  endtask

  // Count the cycles from the first to the last advance of a job while rate_on is set
  bit rate_on;
  int rate_span;
  int rate_cycles;
  bit rate_seen;

  always @(posedge clk) begin
    if (rate_on && dut.advance_valid) begin
      rate_span = rate_seen ? rate_cycles + 1 : 1;
      rate_seen = 1'b1;
    end
    if (rate_on && rate_seen) rate_cycles++;
  end

  // An end at the first byte of every beat, with events and watermark far ahead: the scheduler
  // must still take one class beat a cycle
  task automatic test_event_rate();
    string text;
    int    beats;
    int    saved_stall;
    int    saved_ready;
    bit    saved_full;
    rules_clear();
    rule_add(2);
    comp_set(0, "a", 0, 0, 0, 0, 0, 0);
    comp_set(1, "z", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    text = "";
    beats = 48;
    for (int beat = 0; beat < beats; beat++) text = {text, "axxx"};
    set_flow(0, 24000, text);
    saved_stall = stall_pct;
    saved_ready = match_ready_pct;
    saved_full = event_beat_full;
    stall_pct = 0;
    match_ready_pct = 100;
    event_beat_full = 1'b1;
    rate_seen = 1'b0;
    rate_cycles = 0;
    rate_span = 0;
    rate_on = 1'b1;
    run_job("an end at every beat's first byte", 12, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    rate_on = 1'b0;
    $display("  %0d class beats advanced over %0d cycles", beats, rate_span);
    check("one class beat a cycle with an end in every beat", rate_span <= beats + 2);
    stall_pct = saved_stall;
    match_ready_pct = saved_ready;
    event_beat_full = saved_full;
  endtask

  // Inserts in flight into an entry whose last end leaves it in one of the cycles before
  task automatic test_expiry_in_flight();
    string text;
    int    saved_stall;
    saved_stall = stall_pct;
    stall_pct   = 0;
    for (int form = 1; form < 3; form++) begin
      for (int space = 66; space < 78; space++) begin
        rules_clear();
        rule_add(2);
        comp_set(0, "q", 0, 0, 0, 0, 0, 0);
        comp_set(1, "z", 0, 0, (form == 1) ? 60 : 24, form, 0, 0);
        text = "q";
        for (int i = 0; i < space - ((form == 1) ? 0 : 42); i++) text = {text, "."};
        text = {text, "q.z"};
        set_flow(0, 2100 + space, text);
        run_job($sformatf("insert while the entry expires, form %0d, %0d apart", form, space), 17,
                TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
      end
    end
    stall_pct = saved_stall;
  endtask

  // Class failures of four class groups saved mid-gap and restored into the next job
  task automatic test_class_groups();
    string text_a;
    string text_b;
    int    want;
    int    have;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_NOT_X);
    rule_add(2);
    comp_set(0, "ef", 0, 0, 0, 0, 0, 0);
    comp_set(1, "gh", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_NOT_Y);
    rule_add(2);
    comp_set(0, "ij", 0, 0, 0, 0, 0, 0);
    comp_set(1, "kl", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_NOT_W);
    rule_add(2);
    comp_set(0, "mn", 0, 0, 0, 0, 0, 0);
    comp_set(1, "op", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_LINE);
    rule_add(2);
    comp_set(0, "AB", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_NOT_Y);
    rule_add(2);
    comp_set(0, "EF", 0, 0, 0, 0, 0, 0);
    comp_set(1, "kl", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_LINE);
    text_a = "ab.x.ef.y.ij.w.mn.\n.AB.x.EF.w..";
    text_b = "..cd..gh..kl..op..";
    set_flow(0, 3000, {text_a, text_b});
    run_job("class groups before the save", 18, TRACK_CLEAR, 0, 0, text_a.len() - 1, 1, 0, 0);
    save_job(18);
    restore_job(19);
    run_job("class groups after the restore", 19, TRACK_KEEP, 0, text_a.len(), flow_len[0] - 1, 1,
            0, 0);
    for (int rule = 0; rule < rule_count; rule++) begin
      want = 0;
      have = 0;
      for (int i = 0; i < expect_total; i++) want += (expect_rule[i] == rule);
      for (int i = 0; i < got_total; i++) have += (got_rule[i] == rule);
      check($sformatf("restored class %0d: %0d of %0d matches", link_class[rule][1], have, want),
            have == want);
    end
  endtask

  // Second end at the horizon and one past it, so the lazy expiry and the counter test meet
  // at their edge
  task automatic test_horizon_edge();
    string text;
    int    saved_stall;
    int    horizon;
    saved_stall = stall_pct;
    for (int form = 0; form < 3; form++) begin
      for (int extra = -1; extra <= 1; extra++) begin
        for (int offset = 0; offset < 4; offset++) begin
          stall_pct = (offset == 3) ? 50 : 0;
          rules_clear();
          rule_add(2);
          comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
          comp_set(1, "cd", 0, 0, 20, form, 0, 0);
          horizon = 20 + 2;
          text = "ab";
          for (int i = 0; i < horizon - 2 + extra; i++) text = {text, "."};
          text = {text, "cd"};
          set_flow(0, 4000 + 64 * form + 16 * (extra + 1) + offset, text);
          run_job($sformatf("link at horizon %0d, form %0d, offset %0d", extra, form, offset), 20,
                  TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
        end
      end
      rules_clear();
      rule_add(2);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      comp_set(1, "cd", 0, 0, 20, form, 0, 0);
      for (int extra = 0; extra <= 1; extra++) begin
        text = "ab";
        for (int i = 0; i < 20 + extra; i++) text = {text, "."};
        text = {text, "ab"};
        stall_pct = 0;
        set_flow(0, 4400 + 8 * form + extra, text);
        run_job($sformatf("second end at horizon %0d, form %0d", extra, form), 21, TRACK_CLEAR, 0,
                0, flow_len[0] - 1, 1, (form == int'(FORM_COUNTER)) ? int'(extra == 0) : 0, 0);
      end
    end
    stall_pct = saved_stall;
  endtask

  // A failing byte one to four positions after an end, so that it is applied in or near the
  // cycle that inserts the end
  task automatic test_fail_at_insert();
    string text;
    int    saved_stall;
    saved_stall = stall_pct;
    stall_pct = 0;
    for (int form = 0; form < 3; form++) begin
      for (int lead = 0; lead < 4; lead++) begin
        for (int offset = 0; offset < 4; offset++) begin
          rules_clear();
          rule_add(2);
          comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
          comp_set(1, "cd", 0, 0, 8, form, 1, CLASS_DIGIT);
          text = "ab";
          for (int i = 0; i < lead; i++) text = {text, "1"};
          text = {text, "x"};
          for (int i = lead; i < 4; i++) text = {text, "2"};
          text = {text, "cd..ab"};
          for (int i = 0; i < 5; i++) text = {text, "3"};
          text = {text, "cd"};
          set_flow(0, 4600 + 32 * form + 8 * lead + offset, text);
          run_job($sformatf("failure %0d after an end, form %0d, offset %0d", lead + 1, form, offset),
                  22, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
        end
      end
    end
    stall_pct = saved_stall;
  endtask

  // Bitmap ends read after advances of one to four positions, with dense and sparse events
  task automatic test_bitmap_delta();
    string text;
    string alphabet;
    int    pick;
    int    saved_stall;
    saved_stall = stall_pct;
    alphabet = "ab....";
    for (int round = 0; round < 8; round++) begin
      stall_pct = (round < 4) ? 0 : 50;
      rules_clear();
      rule_add(2);
      comp_set(0, "a", 0, 0, 0, 0, 0, 0);
      comp_set(1, "b", 0, 1, 12, int'(FORM_BITMAP), 1, CLASS_NOT_C);
      rule_add(3);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      comp_set(1, "a", 0, 0, 6, int'(FORM_BITMAP), 0, 0);
      comp_set(2, "b", 0, 2, 40, int'(FORM_BITMAP), 0, 0);
      text = "";
      for (int i = 0; i < 120; i++) begin
        pick = (i % 24 < 8) ? $urandom_range(1) : $urandom_range(5);
        if (i % 37 == 5) text = {text, "c"};
        else text = {text, alphabet.substr(pick, pick)};
      end
      set_flow(0, 4800 + 200 * round + (round % 4), text);
      run_job($sformatf("bitmap after advances of 1 to 4, round %0d", round), 23, TRACK_CLEAR, 0,
              0, flow_len[0] - 1, 1, 0, 0);
    end
    stall_pct = saved_stall;
  endtask

  // Gaps and failing bytes across the wrap of positions modulo 2^14
  task automatic test_wrap();
    string text;
    int    bases[3];
    bases[0] = 16384 - 9;
    bases[1] = 32768 - 23;
    bases[2] = 65536 - 4;
    for (int form = 0; form < 3; form++) begin
      for (int index = 0; index < 3; index++) begin
        rules_clear();
        rule_add(2);
        comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
        comp_set(1, "cd", 0, 0, 30, form, 1, CLASS_LOWER);
        rule_add(2);
        comp_set(0, "ij", 0, 0, 0, 0, 0, 0);
        comp_set(1, "kl", 0, 0, 30, form, 1, CLASS_LOWER);
        rule_add(2);
        comp_set(0, "ef", 0, 0, 0, 0, 0, 0);
        comp_set(1, "gh", 0, 2, 40, (form == int'(FORM_COUNTER)) ? int'(FORM_INTERVAL) : form, 0,
                 0);
        text = "ab.zz1zzcd ij";
        for (int i = 0; i < 7; i++) text = {text, "z"};
        text = {text, "kl ef..ef...gh"};
        for (int i = 0; i < 30; i++) text = {text, "."};
        text = {text, "gh"};
        set_flow(0, bases[index], text);
        run_job($sformatf("positions across 2^14, form %0d, base %0d", form, bases[index]), 24,
                TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
      end
    end
  endtask

  // A job of another flow finishes while the save of the job before it is held, and the saved
  // entries and history are then restored into the first flow's next job
  task automatic test_save_held();
    string text_a;
    string text_b;
    int    split;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 30, int'(FORM_BITMAP), 1, CLASS_NOT_X);
    rule_add(2);
    comp_set(0, "ef", 0, 0, 0, 0, 0, 0);
    comp_set(1, "gh", 0, 0, 300, int'(FORM_INTERVAL), 1, CLASS_NOT_C);
    rule_add(2);
    comp_set(0, "ij", 0, 0, 0, 0, 0, 0);
    comp_set(1, "kl", 0, 0, 40, int'(FORM_COUNTER), 1, CLASS_LOWER);
    text_a = "ef.c. efzz ijzzabzzzz";
    split  = text_a.len();
    text_a = {text_a, "zzcdkl ef..gh"};
    text_b = "xxcc..ab.xxx.cx";
    set_flow(0, 16360, text_a);
    set_flow(1, 700, text_b);
    run_job("flow A before a held save", 25, TRACK_CLEAR, 0, 0, split - 1, 1, 0, 0);
    fork
      save_job_held(25, 90);
      begin
        repeat (4) @(negedge clk);
        run_job("flow B during the held save", 26, TRACK_CLEAR, 1, 0, flow_len[1] - 1, 1, 0, 0);
      end
    join
    check($sformatf("held save of flow A: %0d beats, %0d entries", saved_total, saved_count),
          saved_total == 4 + saved_count && saved_count > 0 && !saved_dropped);
    restore_job(27);
    save_job(26);
    run_job("flow A after the held save", 27, TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
    save_job(27);
  endtask

  // Entries whose runs are all capped by a failing byte more than 71 positions old are freed,
  // even though their horizon is far, so a clean job of many such rules keeps room. The save
  // keeps exactly the entries that a start of the next job can use.
  task automatic test_capped_free();
    string text;
    string letters;
    int    uses;
    letters = "ABCDEFGHIJKLMNOPQRST";
    rules_clear();
    for (int rule = 0; rule < letters.len(); rule++) begin
      rule_add(2);
      comp_set(0, letters.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, "z", 0, 0, 3000, int'(FORM_INTERVAL), 1, CLASS_LINE);
    end
    text = "";
    for (int rule = 0; rule < letters.len(); rule++) begin
      text = {text, letters.substr(rule, rule), "\n......"};
    end
    set_flow(0, 5200, text);
    run_job("entries freed by old failing bytes", 28, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
    save_job(28);
    next_job_uses(0, flow_len[0] - 1, uses);
    check($sformatf("save after old failing bytes: %0d entries, %0d usable", saved_count, uses),
          !saved_dropped && saved_count == uses);
  endtask

  // Count the two-component rules whose first component ends in the job at an end that a
  // start in the flow's next job could still extend, from the job's bytes alone
  task automatic next_job_uses(input int flow, input int last, output int uses);
    int  lowest;
    int  stop;
    bit  usable;
    bit  clean;
    uses = 0;
    for (int rule = 0; rule < rule_count; rule++) begin
      if (rule_comps[rule] != 2) continue;
      compute_reach(flow, rule);
      usable = 0;
      lowest = last + 2 - longest(rule, 1);
      for (int prior = 0; prior <= last && !usable; prior++) begin
        if (!reach[0][prior]) continue;
        for (int start = (lowest > prior + 1) ? lowest : prior + 1;
             start - prior - 1 <= link_max[rule][1] && !usable; start++) begin
          if (start - prior - 1 < link_min[rule][1]) continue;
          stop  = (start - 1 < last) ? start - 1 : last;
          clean = 1;
          if (link_class_en[rule][1]) begin
            for (int gap = prior + 1; gap <= stop; gap++) begin
              if (!has_class(flow, gap, link_class[rule][1])) clean = 0;
            end
          end
          usable = clean;
          if (start - 1 >= last) break;
        end
      end
      uses += usable;
    end
  endtask

  // Entries whose runs were all capped 64 to 71 positions before the job end can serve no
  // start of the next job. Restored, they would stay until their horizon, because the context
  // holds 64 positions of class history, and leave the next job too little room.
  task automatic test_capped_save();
    string text_a;
    string text_b;
    string text;
    string literal;
    string old_letters;
    string new_letters;
    int    split;
    int    uses;
    old_letters = "ABCDEFGHIJKLMN";
    new_letters = "QRSTUVWXYa";
    rules_clear();
    for (int rule = 0; rule < old_letters.len(); rule++) begin
      rule_add(2);
      comp_set(0, old_letters.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, (rule < 7) ? "z" : "y", 0, 0, 3000,
               (rule < 7) ? int'(FORM_INTERVAL) : int'(FORM_COUNTER), 1, CLASS_LINE);
    end
    rule_add(2);
    comp_set(0, "P", 0, 0, 0, 0, 0, 0);
    comp_set(1, "z", 0, 0, 3000, int'(FORM_INTERVAL), 1, CLASS_LINE);
    for (int rule = 0; rule < new_letters.len(); rule++) begin
      rule_add(2);
      comp_set(0, new_letters.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, (rule < 6) ? "x" : "w", 0, 0, 3000, int'(FORM_INTERVAL), 1, CLASS_LINE);
    end
    text_a = {old_letters, "\n"};
    for (int i = 0; i < 10; i++) text_a = {text_a, "."};
    text_a = {text_a, "P"};
    for (int i = 0; i < 56; i++) text_a = {text_a, "."};
    split  = text_a.len();
    text_b = {new_letters, "..x.w.z.y.."};
    set_flow(0, 6000, {text_a, text_b});
    run_job("links capped 67 positions before the job end", 33, TRACK_CLEAR, 0, 0, split - 1, 1,
            0, 0);
    save_job(33);
    next_job_uses(0, split - 1, uses);
    check($sformatf("save of capped links: %0d entries, %0d still usable", saved_count, uses),
          !saved_dropped && saved_count == uses && saved_total == 4 + saved_count);
    restore_job(34);
    run_job("next job after the capped links", 34, TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
    save_job(34);
    check($sformatf("save of the next job: %0d entries", saved_count),
          !saved_dropped && saved_count == new_letters.len() + 1);

    // Sweep the cap around the last age at which a 64-byte literal from the failing byte
    // still ends in the next job
    literal = "\n";
    for (int i = 0; i < 63; i++) literal = {literal, "."};
    for (int form = 0; form < 3; form += 2) begin
      for (int age = 60; age <= 66; age++) begin
        rules_clear();
        rule_add(2);
        comp_set(0, "A", 0, 0, 0, 0, 0, 0);
        comp_set(1, literal, 0, 0, 3000, form, 1, CLASS_LINE);
        text = {"A..", literal, "........"};
        split = 3 + age + 1;
        set_flow(0, 6200 + 128 * form + age, text);
        run_job($sformatf("cap %0d before the job end, form %0d", age, form), 35, TRACK_CLEAR, 0,
                0, split - 1, 1, 0, 0);
        save_job(35);
        next_job_uses(0, split - 1, uses);
        check($sformatf("save with the cap %0d before the end: %0d entries, %0d usable", age,
                        saved_count, uses), !saved_dropped && saved_count == uses);
        restore_job(36);
        run_job($sformatf("next job, cap %0d before, form %0d", age, form), 36, TRACK_KEEP, 0,
                split, flow_len[0] - 1, 1, 0, 0);
        save_job(36);
      end
    end
  endtask

  // Save with the output ready on a random share of the cycles
  task automatic save_job_random(input int tag, input int ready_pct);
    lane_track_save_tag = TAG_W'(tag);
    lane_track_save_req_valid = 1'b1;
    @(posedge clk);
    while (!track_lane_save_req_ready) @(posedge clk);
    @(negedge clk);
    lane_track_save_req_valid = 1'b0;
    saved_total = 0;
    forever begin
      lane_track_save_ready = ($urandom_range(99) < ready_pct);
      @(posedge clk);
      if (track_lane_save_valid && lane_track_save_ready) begin
        saved_beat[saved_total] = track_lane_save;
        saved_count = int'(track_lane_save_count);
        saved_dropped = track_lane_save_dropped;
        saved_total++;
        if (track_lane_save.last) break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    lane_track_save_ready = 1'b0;
  endtask

  // Save by one of three output patterns: always ready, held for 20 cycles, or ready on half
  // the cycles
  task automatic save_job_style(input int tag, input int style);
    case (style)
      0: save_job(tag);
      1: save_job_held(tag, 20);
      default: save_job_random(tag, 50);
    endcase
  endtask

  // Check a save's beats: four class failure beats, then the entries in index order
  task automatic check_save_beats(input string name, input int count, input bit dropped);
    bit            ok;
    ppk_ctx_beat_t beat;
    ok = (saved_total == 4 + count) && (saved_count == count) && (saved_dropped == dropped);
    for (int i = 0; i < saved_total && ok; i++) begin
      beat = saved_beat[i];
      if (beat.index != CTX_BEAT_W'(CTX_FAIL_BEAT + i)) ok = 0;
      if (beat.last != (i == saved_total - 1)) ok = 0;
    end
    check($sformatf("%s: %0d beats, %0d entries, dropped %0d, expected %0d entries, dropped %0d", name,
                    saved_total, saved_count, saved_dropped, count, dropped), ok);
  endtask

  // Sweep the two ways a run stops counting at the next expected offset. Clip: a failing byte
  // at or before the first end plus the gap minimum leaves no start, one after it leaves one.
  // Longest match: the next literal, which starts at the failing byte, ends in the next job
  // only while that byte lies less than its length before the next expected offset.
  task automatic test_save_boundary();
    string literal;
    string text;
    string next_text;
    int    split;
    int    uses;
    int    case_index;
    case_index = 0;
    for (int form = 0; form < 3; form += 2) begin
      for (int gap_min = 0; gap_min <= 5; gap_min += 5) begin
        for (int cap = gap_min; cap <= gap_min + 1; cap++) begin
          if (cap == 0) continue;
          rules_clear();
          rule_add(2);
          comp_set(0, "A", 0, 0, 0, 0, 0, 0);
          comp_set(1, "\nzzzzzz", 0, gap_min, 200, form, 1, CLASS_LINE);
          text = "A";
          for (int i = 1; i < cap; i++) text = {text, "."};
          text = {text, "\n"};
          split = text.len();
          set_flow(0, 7000 + 64 * case_index, {text, "zzzzzz.."});
          case_index++;
          run_job($sformatf("failing byte %0d after the end, gap %0d, form %0d", cap, gap_min, form), 90,
                  TRACK_CLEAR, 0, 0, split - 1, 1, 0, 0);
          save_job(90);
          next_job_uses(0, split - 1, uses);
          check($sformatf("save with the failing byte %0d after the end, gap %0d, form %0d: %0d entries, %0d usable",
                          cap, gap_min, form, saved_count, uses),
                !saved_dropped && saved_count == uses && uses == ((cap > gap_min) ? 1 : 0));
          restore_job(91);
          run_job($sformatf("next job, failing byte %0d after the end, gap %0d, form %0d", cap, gap_min, form), 91,
                  TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
          save_job(91);
        end
      end
      for (int length = 1; length <= 7; length++) begin
        if (length != 1 && length != 2 && length != 7) continue;
        literal = "\n";
        for (int i = 1; i < length; i++) literal = {literal, "z"};
        for (int tail = length - 2; tail <= length - 1; tail++) begin
          if (tail < 0) continue;
          rules_clear();
          rule_add(2);
          comp_set(0, "A", 0, 0, 0, 0, 0, 0);
          comp_set(1, literal, 0, 0, 200, form, 1, CLASS_LINE);
          text = "A\n";
          for (int i = 0; i < tail; i++) text = {text, "z"};
          split = text.len();
          next_text = "";
          for (int i = tail + 1; i < length; i++) next_text = {next_text, "z"};
          set_flow(0, 7000 + 64 * case_index, {text, next_text, ".."});
          case_index++;
          run_job($sformatf("%0d-byte literal, failing byte %0d before the end, form %0d", length, tail + 1, form),
                  90, TRACK_CLEAR, 0, 0, split - 1, 1, 0, 0);
          save_job(90);
          next_job_uses(0, split - 1, uses);
          check($sformatf("save with a %0d-byte literal, failing byte %0d before the end, form %0d: %0d entries, %0d usable",
                          length, tail + 1, form, saved_count, uses),
                !saved_dropped && saved_count == uses && uses == ((tail + 2 <= length) ? 1 : 0));
          restore_job(91);
          run_job($sformatf("next job, %0d-byte literal, failing byte %0d before, form %0d", length, tail + 1,
                            form), 91, TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
          save_job(91);
        end
      end
    end
  endtask

  // Sequence the save's beats when candidates fail at the pick: live entries followed by
  // unusable ones, only unusable ones, and one more candidate than the save keeps with the last
  // unusable or all live, each with the output always ready, held, and ready half the time
  task automatic test_save_beats();
    string text;
    string letters;
    int    live;
    int    dead;
    int    split;
    int    uses;
    int    shape;
    letters = "ABCDEFGHIJKLMNOP";
    for (int style = 0; style < 3; style++) begin
      for (shape = 0; shape < 4; shape++) begin
        case (shape)
          0: begin
            live = 3;
            dead = 3;
          end
          1: begin
            live = 0;
            dead = 4;
          end
          2: begin
            live = ppk_track_pkg::SAVE_ENTRIES;
            dead = 1;
          end
          default: begin
            live = ppk_track_pkg::SAVE_ENTRIES + 1;
            dead = 0;
          end
        endcase

        // Ends in index order, the live ones first, then a line break 2 positions after the
        // last end, which clips the runs of gap minimum 5 and leaves those of 0
        rules_clear();
        for (int rule = 0; rule < live + dead; rule++) begin
          rule_add(2);
          comp_set(0, letters.substr(rule, rule), 0, 0, 0, 0, 0, 0);
          comp_set(1, "\nzzzzz", 0, (rule < live) ? 0 : 5, 200, (rule % 2 == 0) ? int'(FORM_INTERVAL) :
                   int'(FORM_COUNTER), 1, CLASS_LINE);
        end
        text = {letters.substr(0, live + dead - 1), ".\n"};
        split = text.len();
        set_flow(0, 8000 + 256 * style + 64 * shape, {text, "zzzzz.."});
        run_job($sformatf("%0d live and %0d unusable ends, output style %0d", live, dead, style), 92,
                TRACK_CLEAR, 0, 0, split - 1, 1, 0, 0);
        save_job_style(92, style);
        check_save_beats($sformatf("save of %0d live and %0d unusable entries, output style %0d", live, dead,
                                   style), (live > ppk_track_pkg::SAVE_ENTRIES) ?
                         ppk_track_pkg::SAVE_ENTRIES : live, live > ppk_track_pkg::SAVE_ENTRIES);
        if (live > ppk_track_pkg::SAVE_ENTRIES) continue;
        next_job_uses(0, split - 1, uses);
        check($sformatf("save of %0d live and %0d unusable entries: %0d usable", live, dead, uses),
              saved_count == uses);
        restore_job(93);
        run_job($sformatf("next job after %0d live and %0d unusable ends, output style %0d", live, dead, style),
                93, TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
        save_job(93);
      end
    end
  endtask

  // A failing byte leaves the history before the next component arrives, while the next
  // flow's context is restored
  task automatic test_fail_leaves_history();
    string text;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 1000, int'(FORM_INTERVAL), 1, CLASS_DIGIT);
    text = "ab";
    for (int i = 0; i < 8; i++) text = {text, "1"};
    text = {text, "x"};
    for (int i = 0; i < 190; i++) text = {text, "2"};
    text = {text, "cd ab"};
    for (int i = 0; i < 150; i++) text = {text, "3"};
    text = {text, "cd"};
    set_flow(0, 5600, text);
    fork
      run_job("failing byte past the history", 29, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
      begin
        repeat (60) @(negedge clk);
        restore_job(30);
      end
    join
    save_job(30);
  endtask

  // Class failure beats restored in the cycle of the job start and in cycles of an advance,
  // then a fresh job on the same tag, which must start from no failures
  task automatic test_restore_collisions();
    string text_a;
    string text_b;
    int    split;
    int    saved_stall;
    bit    met;
    saved_stall = stall_pct;
    stall_pct = 0;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_NOT_Y);
    rule_add(2);
    comp_set(0, "ef", 0, 0, 0, 0, 0, 0);
    comp_set(1, "gh", 0, 0, 40, int'(FORM_INTERVAL), 1, CLASS_NOT_Y);
    rule_add(2);
    comp_set(0, "ij", 0, 0, 0, 0, 0, 0);
    comp_set(1, "kl", 0, 0, 40, int'(FORM_BITMAP), 1, CLASS_NOT_W);
    text_a = "ab.y.ef.y.ij.w.";
    text_b = "............cd..gh..kl..";
    split  = text_a.len();
    set_flow(0, 7000, {text_a, text_b});
    set_flow(1, 7200, "ab..cd..ef");

    // Beat of classes 8 to 11 in the start cycle
    run_job("before a restore at the job start", 41, TRACK_CLEAR, 0, 0, split - 1, 1, 0, 0);
    save_job(41);
    restore_except(43, 2);
    start_beat = saved_beat[2];
    start_beat.tag = TAG_W'(43);
    start_beat_valid = 1'b1;
    run_job("class failures restored at the job start", 43, TRACK_KEEP, 0, split,
            flow_len[0] - 1, 1, 0, 0);
    check("restore beat taken in the job's start cycle", start_beat_met);
    save_job(43);
    check_saved_fail("history saved after a restore at the job start", 0, flow_len[0] - 1);

    // Fresh job on the same tag, with nothing restored
    run_job("fresh job on the tag of that restore", 43, TRACK_CLEAR, 1, 0, flow_len[1] - 1, 1, 0,
            0);
    save_job(43);
    check_saved_fail("history of the fresh job", 1, flow_len[1] - 1);

    // Beat of classes 8 to 11 in the cycle of the first or second advance
    for (int nth = 1; nth <= 2; nth++) begin
      run_job($sformatf("before a restore at advance %0d", nth), 45, TRACK_CLEAR, 0, 0, split - 1,
              1, 0, 0);
      save_job(45);
      restore_except(47, 2);
      fork
        run_job($sformatf("class failures restored at advance %0d", nth), 47, TRACK_KEEP, 0,
                split, flow_len[0] - 1, 1, 0, 0);
        restore_at_advance(47, 2, nth, met);
      join
      check($sformatf("restore beat taken in the cycle of advance %0d", nth), met);
      save_job(47);
      check_saved_fail($sformatf("history saved after a restore at advance %0d", nth), 0,
                       flow_len[0] - 1);
    end

    // Beat of classes 8 to 11 once 60 to 128 positions have been applied, up to the whole
    // history, four at a time as the class beats come
    text_b = "";
    for (int i = 0; i < 140; i++) text_b = {text_b, (i % 9 == 4) ? "y" : "q"};
    set_flow(0, 7400, {text_a, text_b});
    for (int positions = 60; positions <= 128; positions += (positions == 64) ? 60 : 4) begin
      int shift;
      run_job($sformatf("before a restore after %0d positions", positions), 45, TRACK_CLEAR, 0, 0,
              split - 1, 1, 0, 0);
      save_job(45);
      restore_except(47, 2);
      fork
        run_job($sformatf("class failures restored after %0d positions", positions), 47,
                TRACK_KEEP, 0, split, flow_len[0] - 1, 1, 0, 0);
        restore_after_positions(47, 2, flow_base[0] + split, positions, shift, met);
      join
      check($sformatf("restore beat taken after %0d positions, at %0d", positions, shift),
            met && (shift >= positions));
      save_job(47);
      check_saved_fail($sformatf("history saved after a restore after %0d positions", positions),
                       0, flow_len[0] - 1);
    end
    stall_pct = saved_stall;
  endtask

  // A context of as many live entries as a save keeps, and one more, built from the saves of
  // two jobs and restored into a third
  task automatic test_save_limit();
    string         upper;
    string         lower;
    string         text;
    ppk_ctx_beat_t first_save[32];
    int            first_total;
    int            first_rules;
    int            limit;
    int            combined;
    ppk_ctx_beat_t beat;
    upper = "ABCDEFGHIJKLMNOPQRSTUVWXYZ";
    lower = "abcdefghijklmnopqrstuvwxyz";
    limit = ppk_track_pkg::SAVE_ENTRIES;
    first_rules = limit / 2;
    rules_clear();
    for (int rule = 0; rule <= limit; rule++) begin
      rule_add(2);
      comp_set(0, upper.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, {"z", lower.substr(rule, rule)}, 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    end
    text = "";
    for (int rule = 0; rule <= limit; rule++) text = {text, upper.substr(rule, rule), "."};
    text = {text, "........za"};
    set_flow(0, 10200, text);
    for (int kept = limit; kept <= limit + 1; kept++) begin
      run_job($sformatf("first %0d entries of a combined context", first_rules), 55, TRACK_CLEAR,
              0, 0, 2 * first_rules - 1, 1, 0, 0);
      save_job(55);
      first_total = saved_total;
      for (int i = 0; i < saved_total; i++) first_save[i] = saved_beat[i];
      run_job($sformatf("last %0d entries of a combined context", kept - first_rules), 57,
              TRACK_CLEAR, 0, 2 * first_rules, 2 * kept - 1, 1, 0, 0);
      save_job(57);

      // Keep the second save's history and put every entry behind it
      combined = 4 + (kept - first_rules);
      for (int i = 4; i < first_total; i++) begin
        beat = first_save[i];
        beat.index = CTX_BEAT_W'(CTX_ENTRY_BEAT + combined - 4);
        saved_beat[combined] = beat;
        combined++;
      end
      for (int i = 0; i < combined; i++) begin
        beat = saved_beat[i];
        beat.last = (i == combined - 1);
        saved_beat[i] = beat;
      end
      saved_total = combined;
      restore_job(59);
      run_job($sformatf("job with %0d restored entries", kept), 59, TRACK_KEEP, 0,
              2 * (limit + 1), flow_len[0] - 1, 1, 0, 0);
      save_job(59);
      check($sformatf("save of %0d live entries: %0d kept, dropped %0d", kept, saved_count,
                      saved_dropped),
            (saved_count == limit) && (saved_dropped == (kept > limit)));
    end
  endtask

  // Add the next flow's rules, then the job's: a literal each, or for a burst four rules that
  // share the literal before the last one
  task automatic band_rules(input int entries, input bit burst);
    string upper;
    string lower;
    int    flow_a_rules;
    int    spread;
    int    letter;
    upper = "ABCDEFGHIJKLMNOPQRSTUVWXYZ";
    lower = "abcdefghijklmnopqrstuvwxyz";
    flow_a_rules = TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE;
    spread = flow_a_rules - EVENTS_PER_CYCLE - 1;
    rules_clear();
    for (int rule = 0; rule < entries; rule++) begin
      rule_add(2);
      comp_set(0, lower.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, "QQ", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    end
    for (int rule = 0; rule < flow_a_rules; rule++) begin
      letter = rule;
      if (burst && rule >= spread) letter = (rule < flow_a_rules - 1) ? spread : spread + 1;
      rule_add(2);
      comp_set(0, upper.substr(letter, letter), 0, 0, 0, 0, 0, 0);
      comp_set(1, "ZZ", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    end
  endtask

  // Run the job beside a restore of the next flow's context that starts after the delay
  task automatic band_job(input string name, input int combined, input int delay);
    saved_total = combined;
    for (int i = 0; i < combined; i++) saved_beat[i] = band_context[i];
    fork
      run_job(name, 67, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
      begin
        repeat (delay) @(negedge clk);
        restore_job(68);
      end
    join
    save_job(67);
    save_job(68);
  endtask

  // A job that fills its usable entries while the next flow restores the given number of
  // entries. Its last allocation must find a candidate two cycles after four entries were
  // taken at once, which the burst case gives.
  task automatic test_restore_band(input int entries);
    string         upper;
    string         lower;
    string         text_a;
    string         text_b;
    ppk_ctx_beat_t first_save[32];
    int            first_total;
    int            first_rules;
    int            combined;
    int            flow_a_rules;
    int            spread;
    int            saved_stall;
    ppk_ctx_beat_t beat;
    upper = "ABCDEFGHIJKLMNOPQRSTUVWXYZ";
    lower = "abcdefghijklmnopqrstuvwxyz";
    first_rules = entries / 2;
    flow_a_rules = TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE;
    spread = flow_a_rules - EVENTS_PER_CYCLE - 1;
    saved_stall = stall_pct;
    stall_pct = 0;
    band_rules(entries, 0);
    text_b = "";
    for (int rule = 0; rule < entries; rule++) text_b = {text_b, lower.substr(rule, rule), "."};
    set_flow(1, 11600, text_b);

    // Build the next flow's context from the saves of two of its jobs
    run_job($sformatf("first %0d entries of the next flow's context", first_rules), 65, TRACK_CLEAR,
            1, 0, 2 * first_rules - 1, 1, 0, 0);
    save_job(65);
    first_total = saved_total;
    for (int i = 0; i < saved_total; i++) first_save[i] = saved_beat[i];
    run_job($sformatf("last %0d entries of the next flow's context", entries - first_rules), 66,
            TRACK_CLEAR, 1, 2 * first_rules, 2 * entries - 1, 1, 0, 0);
    save_job(66);
    combined = saved_total;
    for (int i = 4; i < first_total; i++) begin
      beat = first_save[i];
      beat.index = CTX_BEAT_W'(CTX_ENTRY_BEAT + combined - 4);
      saved_beat[combined] = beat;
      combined++;
    end
    for (int i = 0; i < combined; i++) begin
      beat = saved_beat[i];
      beat.last = (i == combined - 1);
      band_context[i] = beat;
    end
    check($sformatf("next flow's context of %0d entries", combined - 4), combined - 4 == entries);

    // Spread the job's ends and start the restore at each delay, so that its last entries
    // meet each of the job's allocations
    text_a = "";
    for (int i = 0; i < 40; i++) text_a = {text_a, "."};
    for (int rule = 0; rule < flow_a_rules; rule++) text_a = {text_a, upper.substr(rule, rule), "."};
    for (int i = 0; i < 20; i++) text_a = {text_a, "."};
    set_flow(0, 11200, text_a);
    for (int delay = 4; delay <= 40; delay += 2) begin
      band_job($sformatf("%0d entries while %0d are restored %0d cycles after the start",
                         flow_a_rules, entries, delay), combined, delay);
    end

    // Send full event beats and take four entries at one end, then the last one a few
    // positions on. Up to three more ends of the first rule move the four into one beat.
    band_rules(entries, 1);
    event_beat_full = 1;
    for (int pad = 0; pad < EVENTS_PER_CYCLE; pad++) begin
      for (int gap = 1; gap <= 6; gap++) begin
        text_a = "";
        for (int i = 0; i < 60; i++) text_a = {text_a, "."};
        for (int rule = 0; rule < spread; rule++) text_a = {text_a, upper.substr(rule, rule), "."};
        for (int i = 0; i < pad; i++) text_a = {text_a, "A."};
        text_a = {text_a, "...", upper.substr(spread, spread)};
        for (int i = 1; i < gap; i++) text_a = {text_a, "."};
        text_a = {text_a, upper.substr(spread + 1, spread + 1)};
        for (int i = 0; i < 20; i++) text_a = {text_a, "."};
        set_flow(0, 11200, text_a);
        band_job($sformatf("%0d entries, four at once and one %0d on, while %0d are restored",
                           flow_a_rules, gap, entries), combined, 4);
      end
    end
    event_beat_full = 0;
    stall_pct = saved_stall;
  endtask

  // A job whose first end comes while the job before it, on another flow, still holds all of
  // its usable entries for a held save
  task automatic test_prev_save_pending();
    string upper;
    string text;
    upper = "ABCDEFGHIJKLMNOPQRSTUVWXYZ";
    rules_clear();
    for (int rule = 0; rule < TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE; rule++) begin
      rule_add(2);
      comp_set(0, upper.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, "zz", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    end
    rule_add(2);
    comp_set(0, "q", 0, 0, 0, 0, 0, 0);
    comp_set(1, "w", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    text = "";
    for (int rule = 0; rule < TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE; rule++) begin
      text = {text, upper.substr(rule, rule), "."};
    end
    set_flow(0, 10600, text);
    set_flow(1, 10900, "q.........w");
    run_job("job before, holding its usable entries", 61, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1,
            0, 0);
    fork
      save_job_held(61, 200);
      begin
        repeat (4) @(negedge clk);
        run_job("first end while the job before is saved", 63, TRACK_CLEAR, 1, 0,
                flow_len[1] - 1, 1, 0, 0);
      end
    join
  endtask

  // The same, with the save of the job before asked for only once the current job needs an
  // entry, as when the lane's save unit still writes the context of the job before that
  task automatic test_prev_save_late();
    string upper;
    string text;
    upper = "ABCDEFGHIJKLMNOPQRSTUVWXYZ";
    rules_clear();
    for (int rule = 0; rule < TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE; rule++) begin
      rule_add(2);
      comp_set(0, upper.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, "zz", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    end
    rule_add(2);
    comp_set(0, "q", 0, 0, 0, 0, 0, 0);
    comp_set(1, "w", 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    text = "";
    for (int rule = 0; rule < TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE; rule++) begin
      text = {text, upper.substr(rule, rule), "."};
    end
    set_flow(0, 10600, text);
    set_flow(1, 10900, "q.........w");
    run_job("job before, holding its usable entries until a late save", 61, TRACK_CLEAR, 0, 0,
            flow_len[0] - 1, 1, 0, 0);

    // Ask for the save of the job before here, 200 cycles late
    unsaved_valid = 1'b0;
    fork
      begin
        repeat (200) @(negedge clk);
        save_job(61);
      end
      begin
        repeat (4) @(negedge clk);
        run_job("first end before the job before's save is asked for", 63, TRACK_CLEAR, 1, 0,
                flow_len[1] - 1, 1, 0, 0);
      end
    join
    save_job(63);
  endtask

  // The next flow's entries are restored while the current job fills its usable entries,
  // which must not be taken from it
  task automatic test_restore_beside_job();
    string upper;
    string lower;
    string text_a;
    string text_b1;
    string text_b2;
    int    flow_b_rules;
    int    flow_a_rules;
    int    saved_stall;
    int    tag_b2;
    upper = "ABCDEFGHIJKLMNOPQRSTUVWXYZ";
    lower = "abcdefghijklmnopqrstuvwxyz";
    flow_b_rules = 10;
    flow_a_rules = TRACK_ENTRIES - ppk_track_pkg::EVENT_RESERVE;
    saved_stall = stall_pct;
    stall_pct = 0;
    rules_clear();
    for (int rule = 0; rule < flow_b_rules + flow_a_rules; rule++) begin
      rule_add(2);
      comp_set(0, upper.substr(rule, rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, {(rule < flow_b_rules) ? "z" : "y", lower.substr(rule, rule)}, 0, 0, 3000,
               int'(FORM_INTERVAL), 0, 0);
    end
    text_b1 = "";
    text_b2 = "";
    for (int rule = 0; rule < flow_b_rules; rule++) begin
      text_b1 = {text_b1, upper.substr(rule, rule), "."};
      text_b2 = {text_b2, "z", lower.substr(rule, rule), "."};
    end
    text_a = "";
    for (int i = 0; i < 40; i++) text_a = {text_a, "."};
    for (int rule = flow_b_rules; rule < flow_b_rules + flow_a_rules; rule++) begin
      text_a = {text_a, upper.substr(rule, rule), "."};
    end
    for (int i = 0; i < 20; i++) text_a = {text_a, "."};
    set_flow(0, 8000, text_a);
    set_flow(1, 9000, {text_b1, text_b2});

    // Flow B's next job on a tag of its own, and on the tag of its job before
    for (int round = 0; round < 2; round++) begin
      tag_b2 = (round == 0) ? 51 : 49;
      run_job("flow B before the other flow's job", 49, TRACK_CLEAR, 1, 0, text_b1.len() - 1, 1, 0,
              0);
      save_job(49);
      check($sformatf("save of flow B: %0d entries", saved_count),
            saved_count == flow_b_rules && !saved_dropped);
      fork
        run_job($sformatf("%0d entries while flow B's are restored under tag %0d", flow_a_rules,
                          tag_b2 % JOB_TAGS), 50, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
        begin
          repeat (4) @(negedge clk);
          restore_job(tag_b2);
        end
      join
      save_job(50);
      run_job("flow B after the other flow's job", tag_b2, TRACK_KEEP, 1, text_b1.len(),
              flow_len[1] - 1, 1, 0, 0);
      save_job(tag_b2);
    end
    stall_pct = saved_stall;
  endtask

  // Two-letter upper-case literal of rule r
  function automatic string gate_literal(input int r);
    return $sformatf("%c%c", 8'("A" + r / 26), 8'("A" + r % 26));
  endfunction

  // The next flow restores a whole context while the job before still holds its usable
  // entries for a held save and the current job holds a whole restored context
  task automatic test_restore_gate();
    string lower;
    string text_a;
    string text_b1;
    string text_b2;
    string second;
    int    limit;
    int    usable;
    int    saved_stall;
    int    before_held;
    int    drops;
    time   saved_at;
    time   restored_at;
    ppk_track_pkg::ppk_track_entry_t held;
    lower = "abcdefghijklmnopqrstuvwxyz";
    limit = ppk_track_pkg::SAVE_ENTRIES;
    usable = ppk_track_pkg::USABLE_ENTRIES;
    saved_stall = stall_pct;
    stall_pct = 0;
    rules_clear();
    for (int rule = 0; rule < limit + usable; rule++) begin
      second = "yy";
      if (rule < limit) second = {"z", lower.substr(rule, rule)};
      rule_add(2);
      comp_set(0, gate_literal(rule), 0, 0, 0, 0, 0, 0);
      comp_set(1, second, 0, 0, 3000, int'(FORM_INTERVAL), 0, 0);
    end
    text_b1 = "";
    text_b2 = "";
    for (int rule = 0; rule < limit; rule++) begin
      text_b1 = {text_b1, gate_literal(rule), "."};
      text_b2 = {text_b2, "z", lower.substr(rule, rule), "."};
    end
    text_a = "";
    for (int i = 0; i < 40; i++) text_a = {text_a, "."};
    for (int rule = limit; rule < limit + usable; rule++) text_a = {text_a, gate_literal(rule), "."};
    for (int i = 0; i < 20; i++) text_a = {text_a, "."};
    set_flow(0, 12400, text_a);
    set_flow(1, 12000, {text_b1, text_b2});

    // Save a whole context for the current flow and the next one
    run_job($sformatf("context of %0d entries", limit), 84, TRACK_CLEAR, 1, 0, text_b1.len() - 1,
            1, 0, 0);
    save_job(84);
    check($sformatf("save of %0d entries", saved_count), saved_count == limit && !saved_dropped);
    gate_total = saved_total;
    for (int i = 0; i < saved_total; i++) gate_context[i] = saved_beat[i];

    // Fill the job before while the current flow restores
    fork
      run_job($sformatf("job before with %0d entries while the current flow restores", usable),
              85, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
      begin
        repeat (4) @(negedge clk);
        restore_job(86);
      end
    join
    before_held = 0;
    for (int index = 0; index < TRACK_ENTRIES; index++) begin
      held = dut.entries[index];
      if (held.valid && (held.tag == TAG_W'(85))) before_held++;
    end
    check($sformatf("job before holds %0d entries at its end", before_held), before_held == usable);

    // Hold the save of the job before, run the current job and restore the next flow
    drops = drop_total;
    fork
      begin
        save_job_held(85, 300);
        saved_at = $time;
      end
      begin
        repeat (2) @(negedge clk);
        run_job("current flow behind the held save", 86, TRACK_KEEP, 1, text_b1.len(),
                flow_len[1] - 1, 1, 0, 0);
      end
      begin
        while (!(dut.job_active_q && (dut.cur_tag_q == TAG_W'(86)))) @(negedge clk);
        for (int i = 0; i < gate_total; i++) begin
          lane_track_ctx = gate_context[i];
          lane_track_ctx.tag = TAG_W'(87);
          lane_track_ctx_valid = 1'b1;
          @(posedge clk);
          while (!track_lane_ctx_ready) @(posedge clk);
          @(negedge clk);
          lane_track_ctx_valid = 1'b0;
        end
        restored_at = $time;
      end
    join
    drops = drop_total - drops;
    check("next flow's entries restored once the job before's save has freed its entries",
          restored_at > saved_at);
    check($sformatf("next flow restored beside the held save, %0d beats dropped", drops),
          drops == 0);
    save_job(86);
    run_job("next flow after the held save", 87, TRACK_KEEP, 1, text_b1.len(), flow_len[1] - 1, 1,
            0, 0);
    save_job(87);
    stall_pct = saved_stall;
  endtask

  // Ends whose allowed starts a failing byte right after them clips to nothing, before one end
  // that matches, in the counter and interval forms
  task automatic test_clipped_runs(input int gap_min, input string name);
    string text;
    for (int form = 0; form < 3; form += 2) begin
      rules_clear();
      rule_add(2);
      comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
      comp_set(1, "cd", 0, gap_min, 200, form, 1, CLASS_LOWER);
      text = "";
      for (int i = 0; i < 8; i++) text = {text, "ab."};
      text = {text, "ab"};
      for (int i = 0; i < gap_min + 20; i++) text = {text, "x"};
      text = {text, "cd"};
      set_flow(0, 9400 + 512 * form + gap_min, text);
      run_job($sformatf("%s, gap %0d to 200, form %0d", name, gap_min, form), 53, TRACK_CLEAR, 0,
              0, flow_len[0] - 1, 1, 0, 0);
    end
  endtask

  // Leave room in an interval list whose middle runs a failing byte clipped to nothing
  task automatic test_middle_hole();
    string text;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cdefghijklmnopqrstuv", 0, 10, 12, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    text = "abxabxabxabxabxxabxxabxxab.abxxab";
    for (int i = 0; i < 10; i++) text = {text, "x"};
    text = {text, "cdefghijklmnopqrstuv"};
    set_flow(0, 2400, text);
    run_job("runs clipped to nothing between two live runs", 54, TRACK_CLEAR, 0, 0, flow_len[0] - 1,
            1, 0, 0);

    // Match from the oldest run, which the push must keep over the three emptied ones
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "y.abzzzzzzzzzzzz", 0, 20, 22, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    set_flow(0, 2500, "abxxxabxxxabxxxabxxxxxxy.abzzzzzzzzzzzzxx");
    run_job("oldest live run behind three runs clipped to nothing", 54, TRACK_CLEAR, 0, 0,
            flow_len[0] - 1, 1, 0, 0);
  endtask

  // Count a run whose failing byte lies after the new end, which the update may already see
  task automatic test_cap_after_end();
    string text;
    string tail;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    tail = "aby.";
    for (int i = 0; i < 56; i++) tail = {tail, "z"};
    comp_set(1, tail, 0, 0, 10, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    text = "";
    for (int i = 0; i < 139; i++) text = {text, "x"};
    for (int i = 0; i < 3; i++) begin
      text = {text, "ab."};
      for (int j = 0; j < 7; j++) text = {text, "x"};
    end
    for (int i = 0; i < 17; i++) text = {text, "x"};
    text = {text, "ab"};
    for (int i = 0; i < 10; i++) text = {text, "x"};
    text = {text, tail, "xx"};
    set_flow(0, 2600, text);
    run_job("four live runs, the newest capped after the new end", 55, TRACK_CLEAR, 0, 0,
            flow_len[0] - 1, 1, 0, 1);
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 20, 200, int'(FORM_COUNTER), 1, CLASS_LOWER);
    text = "abxab.";
    for (int i = 0; i < 30; i++) text = {text, "x"};
    text = {text, "cd"};
    set_flow(0, 3000, text);
    run_job("counter end clipped only after the second end", 56, TRACK_CLEAR, 0, 0,
            flow_len[0] - 1, 1, 1, 0);
    text = "ab.ab";
    for (int i = 0; i < 30; i++) text = {text, "x"};
    text = {text, "cd"};
    set_flow(0, 3100, text);
    run_job("counter end clipped before the second end", 57, TRACK_CLEAR, 0, 0, flow_len[0] - 1,
            1, 0, 0);

    // Put the failing byte at the first allowed start and one before it, with a long next
    // literal so that only the emptiness test can tell the two apart
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cdefghij", 0, 5, 20, int'(FORM_COUNTER), 1, CLASS_LOWER);
    set_flow(0, 3200, "abxxxx.abxxxxxxcdefghij");
    run_job("counter end clipped at its first allowed start less one", 67, TRACK_CLEAR, 0, 0,
            flow_len[0] - 1, 1, 0, 0);
    set_flow(0, 3300, "abxxxxx.abxxxxxxcdefghij");
    run_job("counter end clipped after its first allowed start", 68, TRACK_CLEAR, 0, 0,
            flow_len[0] - 1, 0, 1, 0);
  endtask

  // Judge a merged run by its newest end that a failing byte left a start
  task automatic test_clipped_newest();
    string text;
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 4, 56, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    text = "ababab.";
    for (int i = 0; i < 3; i++) text = {text, "abxxxxxx."};
    for (int i = 0; i < 27; i++) text = {text, "x"};
    text = {text, "abxxxxcd"};
    set_flow(0, 3200, text);
    run_job("merged run clipped back past the horizon", 58, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1,
            0, 0);
  endtask

  // Merge intervals that abut at a failing end byte when the gap minimum is 0
  task automatic test_abutting();
    rules_clear();
    rule_add(2);
    comp_set(0, "a.", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 0, 200, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    set_flow(0, 3300, "a.a.a.a.a.xxcd");
    run_job("abutting intervals", 59, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);

    // Keep the runs apart when a gap minimum leaves a hole after the failing end byte. Repeat
    // at every lane alignment and lead, since whether the end's own failing byte has been
    // applied when the end arrives depends on the stalls.
    rules_clear();
    rule_add(2);
    comp_set(0, "a.", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cdefghij", 0, 2, 10, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    for (int lead = 0; lead < 8; lead++) begin
      string text;
      text = "";
      for (int index = 0; index < lead; index++) text = {text, "x"};
      set_flow(0, 3400 + 17 * lead, {text, "a.xxxa.cdefghijcdefghij"});
      run_job($sformatf("intervals apart by the gap minimum, %0d bytes ahead", lead), 59, TRACK_CLEAR,
              0, 0, flow_len[0] - 1, 1, 0, 0);
    end
  endtask

  // Keep a run merged over more than 2^14 positions usable
  task automatic test_long_run();
    rules_clear();
    rule_add(2);
    comp_set(0, "ab", 0, 0, 0, 0, 0, 0);
    comp_set(1, "cd", 0, 10, 1000, int'(FORM_INTERVAL), 1, CLASS_LOWER);
    set_flow(0, 0, "cd");
    flow_len[0] = 16388;
    for (int i = 0; i < 16386; i++) begin
      flow_byte[0][i] = ((i % 400) == 0) ? "a" : ((i % 400) == 1) ? "b" : "x";
    end
    flow_byte[0][16386] = "c";
    flow_byte[0][16387] = "d";
    run_job("run merged over 16,386 positions", 60, TRACK_CLEAR, 0, 0, flow_len[0] - 1, 1, 0, 0);
  endtask

  task automatic test_random(input int rounds);
    string text;
    int    comps;
    int    gap_min;
    int    gap_max;
    int    form;
    string alphabet;
    int    pick;
    string words[6];
    words[0] = "ab";
    words[1] = "ba";
    words[2] = "abc";
    words[3] = "cab";
    words[4] = "a";
    words[5] = "bcab";
    alphabet = "abc1 ";
    for (int round = 0; round < rounds; round++) begin
      rules_clear();
      for (int rule = 0; rule < 6; rule++) begin
        comps = $urandom_range(3, 1);
        rule_add(comps);
        for (int comp = 0; comp < comps; comp++) begin
          gap_min = $urandom_range(6);
          gap_max = gap_min + $urandom_range(($urandom_range(3) == 0) ? 200 : 20);
          form = (gap_max + 5 <= 63 && $urandom_range(1)) ? int'(FORM_BITMAP) : int'(FORM_INTERVAL);
          comp_set(comp, words[$urandom_range(5)], $urandom_range(4) == 0, gap_min, gap_max, form,
                   $urandom_range(2) == 0, $urandom_range(3));
          if (lit_approx[rule_count-1][comp] && lit_len[rule_count-1][comp] < 4) begin
            comp_set(comp, "abca", 1, gap_min, gap_max, form, link_class_en[rule_count-1][comp],
                     link_class[rule_count-1][comp]);
          end
        end
      end
      text = "";
      for (int i = 0; i < 160; i++) begin
        pick = $urandom_range(4);
        text = {text, alphabet.substr(pick, pick)};
      end
      set_flow(0, ($urandom_range(3) == 0) ? 0 : $urandom_range(20000), text);
      run_job($sformatf("random %0d", round), $urandom_range(JOB_TAGS - 1), TRACK_CLEAR, 0, 0,
              flow_len[0] - 1, 1, -1, -1);
    end
  endtask

  initial begin
    int seed;
    passed = 0;
    drop_total = 0;
    unsaved_valid = 0;
    failed = 0;
    match_ready_pct = 70;
    stall_pct = 20;
    mark_lag = 0;
    start_beat_valid = 0;
    start_beat_met = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("Tracker unit test, seed %0d", seed);
    void'($urandom(seed));
    rst_n = 1'b0;
    lane_track_job_valid = 1'b0;
    lane_track_job = '0;
    lane_track_class_valid = 1'b0;
    lane_track_class = '0;
    lane_track_ctx_valid = 1'b0;
    lane_track_ctx = '0;
    lane_track_save_req_valid = 1'b0;
    lane_track_save_tag = '0;
    lane_track_save_ready = 1'b0;
    lane_track_done_ready = 1'b0;
    verify_track_event_valid = '0;
    verify_track_event = '0;
    verify_track_watermark = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Run the restore band alone
    if ($test$plusargs("restore_band")) begin
      test_restore_band(ppk_track_pkg::SAVE_ENTRIES);
      test_restore_band(ppk_track_pkg::SAVE_ENTRIES - 1);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Run the next flow's restore beside a held save alone
    if ($test$plusargs("restore_gate")) begin
      test_restore_gate();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Run the job whose job before is saved late alone
    if ($test$plusargs("prev_save_late")) begin
      test_prev_save_late();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Run the clipped intervals with a small gap minimum alone
    if ($test$plusargs("small_gap_min")) begin
      test_clipped_runs(20, "ends clipped to nothing with a small gap minimum");
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    test_paper();
    test_classes();
    test_bitmap_limit();
    test_approx();
    test_digits();
    test_anchors();
    test_same_position();
    test_stream_start();
    test_lagging_mark();
    test_interval_overflow();
    test_table_overflow();
    test_save_restore();
    test_back_to_back();
    test_expiry_in_flight();
    test_class_groups();
    test_horizon_edge();
    test_fail_at_insert();
    test_bitmap_delta();
    test_wrap();
    test_save_held();
    test_capped_free();
    test_capped_save();
    test_save_boundary();
    test_save_beats();
    test_restore_collisions();
    test_restore_beside_job();
    test_clipped_runs(100, "ends clipped to nothing");
    test_clipped_runs(20, "ends clipped to nothing with a small gap minimum");
    test_middle_hole();
    test_cap_after_end();
    test_clipped_newest();
    test_abutting();
    test_long_run();
    test_save_limit();
    test_prev_save_pending();
    test_restore_gate();
    test_fail_leaves_history();
    test_random(20);
    test_event_rate();
    repeat (20) @(negedge clk);
    check("idle at the end", track_csr_idle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
