// Completion scoreboard

module ppk_scoreboard;
  import ppk_rule_pkg::*;
  import ppk_ref_pkg::*;

  localparam int MAX_PENDING = 4096;
  localparam int FLOWS = 1 << 20;
  localparam bit [15:0] MATCH_CHECKED_FLAGS = (16'd1 << FLAG_OVERLAP) | (16'd1 << FLAG_OVERLAP_MISMATCH) |
                                              (16'd1 << FLAG_GAP) | (16'd1 << FLAG_STATE_RESET) |
                                              (16'd1 << FLAG_CTX_ERROR) | (16'd1 << FLAG_MATCH_LIMIT);
  localparam bit [15:0] LOSS_FLAGS = (16'd1 << FLAG_RETRIGGER) | (16'd1 << FLAG_OVERFLOW) |
                                     (16'd1 << FLAG_DMA_ERROR) | (16'd1 << FLAG_BUDGET);

  int passed = 0;
  int failed = 0;
  bit verbose = 0;
  int unsigned match_limit = 32'hFFFF_FFFF;
  longint submitted_count = 0;

  // Jobs submitted and not yet completed
  bit pend_valid[MAX_PENDING];
  int pend_ring[MAX_PENDING];
  int pend_flow[MAX_PENDING];
  longint unsigned pend_cookie[MAX_PENDING];
  int pend_slot[MAX_PENDING];
  int pend_epoch[MAX_PENDING];
  longint pend_sequence[MAX_PENDING];
  ppk_ref_job_result pend_expected[MAX_PENDING];

  // Saved contexts and losses as the completions show them
  bit flow_known[FLOWS];
  int known_flows[$];
  bit ctx_valid[FLOWS];
  int ctx_slot[FLOWS];
  int ctx_epoch[FLOWS];
  bit loss_valid[FLOWS];
  longint loss_offset[FLOWS];
  longint loss_last[FLOWS];

  bit slot_known[8];
  int slot_epoch[8];

  bit [63:0] sorted_got[$];

  task automatic pass_fail(bit ok, string name, string detail = "");
    if (ok) begin
      passed++;
      if (verbose) $display("[sb] pass %s", name);
    end else begin
      failed++;
      $display("[sb] FAIL %s %s", name, detail);
    end
  endtask

  task automatic sb_set_match_limit(int unsigned limit);
    match_limit = limit;
  endtask

  // Forget every job and context, after a reset and a new generation
  task automatic sb_reset();
    for (int i = 0; i < MAX_PENDING; i++) pend_valid[i] = 0;
    for (int i = 0; i < known_flows.size(); i++) begin
      ctx_valid[known_flows[i]] = 0;
      loss_valid[known_flows[i]] = 0;
    end
    for (int s = 0; s < 8; s++) slot_known[s] = 0;
  endtask

  task automatic note_flow(int flow);
    if (!flow_known[flow]) begin
      flow_known[flow] = 1;
      known_flows.push_back(flow);
    end
  endtask

  // A null expected result means the descriptor must fail its check
  task automatic sb_job_submitted(int ring, int flow, longint unsigned cookie, int slot, int epoch,
                                  ppk_ref_job_result expected);
    int free_entry;
    free_entry = -1;
    for (int i = 0; i < MAX_PENDING && free_entry < 0; i++) if (!pend_valid[i]) free_entry = i;
    if (free_entry < 0) $fatal(1, "[sb] more than %0d jobs outstanding", MAX_PENDING);
    note_flow(flow);
    pend_valid[free_entry] = 1;
    pend_ring[free_entry] = ring;
    pend_flow[free_entry] = flow;
    pend_cookie[free_entry] = cookie;
    pend_slot[free_entry] = slot;
    pend_epoch[free_entry] = epoch;
    pend_sequence[free_entry] = submitted_count;
    pend_expected[free_entry] = expected;
    submitted_count++;
  endtask

  task automatic sb_slot_loaded(int slot, int epoch);
    int flow;
    bit busy;
    for (int i = 0; i < known_flows.size(); i++) begin
      flow = known_flows[i];
      if (!ctx_valid[flow] || ctx_slot[flow] != slot || ctx_epoch[flow] == (epoch & 8'hFF)) continue;

      // A job still in flight may already have moved the context away
      busy = 0;
      for (int j = 0; j < MAX_PENDING; j++) if (pend_valid[j] && pend_flow[j] == flow) busy = 1;
      if (!busy)
        pass_fail(0, "slot rewritten while a saved context holds its epoch",
                  $sformatf("slot %0d epoch %0d flow %0d holds epoch %0d", slot, epoch, flow, ctx_epoch[flow]));
    end
    slot_known[slot] = 1;
    slot_epoch[slot] = epoch & 8'hFF;
  endtask

  task automatic sb_flow_dropped(int flow);
    ctx_valid[flow] = 0;
    loss_valid[flow] = 0;
  endtask

  // Compare a written list with the model's, ties in end offset in any order
  task automatic compare_matches(string name, ppk_ref_job_result expected, ppk_ref_job_result got, bit prefix);
    ppk_ref_match_t m;
    bit [63:0] key;
    bit ok;
    int i;
    int j;
    int last_end;
    string detail;

    ok = 1;
    detail = "";
    sorted_got.delete();
    last_end = -1;
    for (i = 0; i < got.num_matches(); i++) begin
      m = got.get_match(i);
      if (longint'(m.end_offset) < longint'(last_end) && last_end >= 0) begin
        ok = 0;
        detail = $sformatf("record %0d out of end-offset order", i);
      end
      last_end = m.end_offset;
      sorted_got.push_back({m.end_offset, m.rule});
    end
    for (i = 1; i < sorted_got.size(); i++) begin
      key = sorted_got[i];
      j = i - 1;
      while (j >= 0 && sorted_got[j] > key) begin
        sorted_got[j + 1] = sorted_got[j];
        j--;
      end
      sorted_got[j + 1] = key;
    end

    // Walk both lists, letting the last written offset take any of its ties
    j = 0;
    for (i = 0; i < sorted_got.size() && ok; i++) begin
      key = sorted_got[i];
      while (j < expected.num_matches()) begin
        m = expected.get_match(j);
        if ({m.end_offset, m.rule} >= key) break;
        if (!prefix || m.end_offset != key[63:32]) begin
          ok = 0;
          detail = $sformatf("missing rule %0d at %0d", m.rule, m.end_offset);
          break;
        end
        j++;
      end
      if (!ok) break;
      if (j >= expected.num_matches()) begin
        ok = 0;
        detail = $sformatf("extra rule %0d at %0d", key[31:0], key[63:32]);
      end else begin
        m = expected.get_match(j);
        if ({m.end_offset, m.rule} != key) begin
          ok = 0;
          detail = $sformatf("extra rule %0d at %0d", key[31:0], key[63:32]);
        end
        j++;
      end
    end
    if (ok && !prefix && j != expected.num_matches()) begin
      m = expected.get_match(j);
      ok = 0;
      detail = $sformatf("missing rule %0d at %0d", m.rule, m.end_offset);
    end
    pass_fail(ok, name, detail);
  endtask

  task automatic sb_job_completed(int ring, longint unsigned cookie, bit [15:0] status, int unsigned match_count,
                                  int unsigned written, int unsigned bytes_scanned, int unsigned overlap_mismatch,
                                  ppk_ref_job_result got);
    int entry;
    int flow;
    int slot;
    int epoch;
    longint limit;
    bit in_order;
    bit loss_expected;
    bit loss_fuzzy;
    bit [15:0] mask;
    bit [15:0] expected_flags;
    bit [15:0] dont_care;
    longint offset;
    longint last;
    string name;
    ppk_ref_job_result expected;

    // Find the job, then check that it is the oldest of its flow on the ring
    entry = -1;
    for (int i = 0; i < MAX_PENDING && entry < 0; i++)
      if (pend_valid[i] && pend_ring[i] == ring && pend_cookie[i] == cookie) entry = i;
    pass_fail(entry >= 0, "job completes once", $sformatf("ring %0d cookie %h unknown or completed before", ring, cookie));
    if (entry < 0) return;
    flow = pend_flow[entry];
    slot = pend_slot[entry];
    epoch = pend_epoch[entry];
    expected = pend_expected[entry];
    in_order = 1;
    for (int i = 0; i < MAX_PENDING; i++)
      if (pend_valid[i] && pend_ring[i] == ring && pend_flow[i] == flow && pend_sequence[i] < pend_sequence[entry])
        in_order = 0;
    name = $sformatf("ring %0d flow %0d cookie %h", ring, flow, cookie);
    pass_fail(in_order, {"submission order, ", name});
    pend_valid[entry] = 0;

    // Expect a malformed completion with nothing scanned
    if (expected == null) begin
      pass_fail(status == 16'h0001 && match_count == 0 && written == 0 && bytes_scanned == 0 && overlap_mismatch == 0,
                {"malformed, ", name}, $sformatf("status %h count %0d written %0d scanned %0d overlap mismatch %0d", status,
                                                 match_count, written, bytes_scanned, overlap_mismatch));
      return;
    end
    if (status[FLAG_MALFORMED]) begin
      pass_fail(0, {"unexpected MALFORMED, ", name});
      return;
    end
    pass_fail(!slot_known[slot] || slot_epoch[slot] == epoch, {"slot kept its epoch during the job, ", name},
              $sformatf("slot %0d now epoch %0d, job epoch %0d", slot, slot_epoch[slot], epoch));

    // Work out STATE_LOSS from the flags earlier jobs really had
    offset = expected.stream_offset;
    last = offset + expected.length - 1;
    if (expected.restarts) loss_valid[flow] = 0;
    loss_expected = !expected.ctx_error && loss_valid[flow] && offset < loss_offset[flow] + MAX_RULE_SPAN;
    loss_fuzzy = !expected.ctx_error && loss_valid[flow] && !loss_expected && offset < loss_last[flow] + MAX_RULE_SPAN;

    // Check the predictable flags
    expected_flags = expected.expected_flags;
    dont_care = expected.dont_care_flags;
    expected_flags[FLAG_STATE_LOSS] = loss_expected;
    dont_care[FLAG_STATE_LOSS] = loss_fuzzy;
    limit = expected.capacity < match_limit ? longint'(expected.capacity) : longint'(match_limit);
    if (!(status & ~MATCH_CHECKED_FLAGS)) begin
      expected_flags[FLAG_MATCH_LIMIT] = expected.num_matches() > limit;
      dont_care[FLAG_MATCH_LIMIT] = 0;
    end
    mask = ~dont_care;
    pass_fail((status & mask) == (expected_flags & mask), {"status flags, ", name},
              $sformatf("status %h expected %h don't care %h", status, expected_flags, dont_care));
    if (expected.aborted)
      pass_fail(status[FLAG_DMA_ERROR] || status[FLAG_BUDGET], {"short scan flagged, ", name});
    pass_fail(bytes_scanned == expected.scan_hi - expected.scan_lo, {"bytes scanned, ", name},
              $sformatf("%0d, expected %0d", bytes_scanned, expected.scan_hi - expected.scan_lo));
    pass_fail(got.num_matches() == written, {"records read back equal written, ", name});

    // Check the overlap mismatch count. A job stopped before the end of its overlap counts
    // only the trimmed bytes it read, so the model's count is then an upper bound.
    pass_fail(status[FLAG_OVERLAP_MISMATCH] == (overlap_mismatch != 0), {"overlap mismatch flag and count, ", name},
              $sformatf("flag %0d, count %0d", status[FLAG_OVERLAP_MISMATCH], overlap_mismatch));
    if (expected.dont_care_flags[FLAG_OVERLAP_MISMATCH])
      pass_fail(overlap_mismatch <= expected.overlap_mismatch, {"overlap mismatch count of a stopped job, ", name},
                $sformatf("%0d, at most %0d", overlap_mismatch, expected.overlap_mismatch));
    else
      pass_fail(overlap_mismatch == expected.overlap_mismatch, {"overlap mismatch count, ", name},
                $sformatf("%0d, expected %0d", overlap_mismatch, expected.overlap_mismatch));

    // Check the match list where the specification defines it
    if (!(status & ~MATCH_CHECKED_FLAGS)) begin
      pass_fail(match_count == expected.num_matches(), {"match count, ", name},
                $sformatf("%0d, expected %0d", match_count, expected.num_matches()));
      pass_fail(written == (expected.num_matches() < limit ? expected.num_matches() : limit), {"records written, ", name},
                $sformatf("%0d, limit %0d", written, limit));
      compare_matches({"match list, ", name}, expected, got, written < expected.num_matches());
    end

    // Update the saved context and the loss record
    if (!expected.ctx_error) begin
      ctx_valid[flow] = expected.saved_valid;
      ctx_slot[flow] = expected.saved_slot;
      ctx_epoch[flow] = expected.saved_epoch;
      if (status & LOSS_FLAGS) begin
        loss_valid[flow] = 1;
        loss_last[flow] = last;
        loss_offset[flow] = (status[FLAG_DMA_ERROR] || status[FLAG_BUDGET]) ? expected.scan_lo + bytes_scanned - 1 : last;
      end
      if (expected.flow_end) loss_valid[flow] = 0;
    end
  endtask

  task automatic sb_report();
    for (int i = 0; i < MAX_PENDING; i++)
      if (pend_valid[i])
        pass_fail(0, "job completes exactly once",
                  $sformatf("ring %0d flow %0d cookie %h never completed", pend_ring[i], pend_flow[i], pend_cookie[i]));
    $display("[sb] %0d passed, %0d failed", passed, failed);
  endtask

endmodule
