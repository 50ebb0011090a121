// Tracker state tests: class failures across a context fill, interval clips, restore room

  // Letters have every byte class and '.' has none
  function automatic void track_letter_classes(input ppk_ruleset rs);
    for (int b = 0; b < 256; b++)
      if ((b >= "a" && b <= "z") || (b >= "A" && b <= "Z")) rs.set_byte_class(b, 16'hFFFF);
      else if (b == ".") rs.set_byte_class(b, 16'h0000);
  endfunction

  // Class failures of job 1 kept through a context fill whose bursts return together
  task automatic test_class_restore();
    ppk_ruleset rs;
    string letters;
    int classes [4];
    int flows = 16;
    int third [16];
    int job;
    int failed_flows;
    logic [31:0] data;
    logic [63:0] ctx;
    logic [63:0] bits;
    tb_cycle_limit = 1500000;
    tb_memory_stress();
    tb_init(2, 6);

    tb_note("rules q<x> then w<x> through a bitmap link with one class each, and xyz");
    rs = new(32'hC1A5_0001);
    track_letter_classes(rs);
    letters = "cgjn";
    classes = '{2, 6, 9, 13};
    for (int r = 0; r < 4; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, {"q", letters.substr(r, r)}, LIT_EXACT, {"w", letters.substr(r, r)}, 0, 50,
               LINK_BITMAP, classes[r]);
    tb_rule1(rs, 5, LIT_EXACT, "xyz");
    tb_load(0, rs);

    for (int round = 0; round < 2; round++) begin
      tb_note($sformatf("round %0d: job 1 of %0d flows, '.' at offset 16", round, flows));
      for (int f = 0; f < flows; f++) begin
        tb_set_payload("qcklqgklqjklqnkl.mmmmmmmmmmmm");
        tb_submit(f % 2, 32'(2700 + 32 * round + f), 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
      end
      tb_drain(200000, "first jobs");

      tb_note($sformatf("%0d jobs of other flows to evict the contexts", 3 * CTX_CACHE_ENTRIES));
      for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
        tb_random_payload(32, "klmnop");
        tb_submit(f % 2, 32'(2800 + f), 0, tb_slot_epoch[0], 1, 32'd0, 4, job);
      end
      tb_drain(600000, "jobs of other flows");
      reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
      reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);

      // Return the four bursts of each context fill together, alternating the read IDs
      tb_note("jobs 2 and 3 back to back, context fill bursts held and returned interleaved");
      u_mem.set_pressure(100, 100);
      u_mem.interleave = 1;
      u_mem.rd_alternate = 1;
      u_mem.hold_reads(tb_ctx_base, tb_ctx_base + 1024 * FLOWS, 1024, 4, 40 + 40 * round);
      tb_hold_doorbell = 1;
      for (int f = 0; f < flows; f++) begin
        tb_set_payload("uv");
        tb_submit(f % 2, 32'(2700 + 32 * round + f), 0, tb_slot_epoch[0], 0, 32'd29, 16, job);
        tb_set_payload("wcwgwjwn");
        tb_submit(f % 2, 32'(2700 + 32 * round + f), 0, tb_slot_epoch[0], 0, 32'd31, 16, third[f]);
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(200000, "jobs 2 and 3");
      u_mem.release_reads();
      u_mem.rd_alternate = 0;
      tb_memory_stress();
      tb_note($sformatf("context fills: %0d block groups returned whole, %0d after a wait, %0d read ID switches",
                        u_mem.rd_groups_full, u_mem.rd_groups_timed, u_mem.rd_id_switches));
      if (u_mem.rd_groups_full == 0)
        tb_error("no context fill returned four bursts together, so the case did not arise");

      // Job 3 must not match, since every gap holds the '.' of job 1
      failed_flows = 0;
      for (int f = 0; f < flows; f++)
        if (job_status[third[f]] != 0 || job_match_count[third[f]] != 0) begin
          failed_flows++;
          tb_error($sformatf("flow %0d job 3: status 0x%04h with %0d matches, expected clean with none",
                             2700 + 32 * round + f, job_status[third[f]], job_match_count[third[f]]));
        end
      tb_note($sformatf("round %0d: %0d of %0d flows matched in job 3", round, failed_flows, flows));

      // Next expected offset 39, so offset p is bit p + 25 of every class
      tb_note("FLUSH, then the class failures of each context");
      reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
      reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
      for (int f = 0; f < flows; f++) begin
        ctx = tb_ctx_base + 1024 * (2700 + 32 * round + f);
        if (u_mem.read32(ctx + 8) != 32'd39)
          tb_error($sformatf("flow %0d: next expected offset %0d, expected 39", 2700 + 32 * round + f,
                             u_mem.read32(ctx + 8)));
        for (int c = 0; c < 16; c++) begin
          bits = u_mem.read64(ctx + 96 + 8 * c);
          if (bits[63:25] != 39'(64'd1 << 16))
            tb_error($sformatf("flow %0d class %0d: failure bits 0x%010h for offsets 0 to 38, expected offset 16 alone",
                               2700 + 32 * round + f, c, bits[63:25]));
        end
      end
    end
  endtask

  // Intervals emptied by a class failure take no interval place
  task automatic test_interval_clip();
    ppk_ruleset rs;
    string text;
    int first;
    int next;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'h1C11_0001);
    track_letter_classes(rs);
    tb_rule2(rs, 1, LIT_EXACT, "ab", LIT_EXACT, "cd", 20, 200, LINK_INTERVAL, 3);
    tb_load(0, rs);

    tb_note("'ab.' eight times, 'ab', 40 'x' and 'cd' on a new flow");
    text = "";
    for (int i = 0; i < 8; i++) text = {text, "ab."};
    text = {text, "ab"};
    for (int i = 0; i < 40; i++) text = {text, "x"};
    text = {text, "cd"};
    tb_set_payload(text);
    tb_submit(0, 32'd2900, 0, tb_slot_epoch[0], 1, 32'd0, 16, first);
    tb_drain(20000, "the job of nine ends");

    tb_note("the flow's next job");
    tb_set_payload("xxxxcdxxxx");
    tb_submit(0, 32'd2900, 0, tb_slot_epoch[0], 0, 32'd68, 16, next);
    tb_drain(20000, "the next job");
    tb_note($sformatf("first job status 0x%04h with %0d matches, next job status 0x%04h with %0d matches",
                      job_status[first], job_match_count[first], job_status[next], job_match_count[next]));
    if (job_status[first] != 0 || job_match_count[first] != 1 || u_mem.read64(job_result_addr[first]) != 64'h1_0000_0043)
      tb_error($sformatf("first job: status 0x%04h with %0d matches, expected status 0 and rule 1 at 67",
                         job_status[first], job_match_count[first]));

    // Expect the 'ab' at 24 to reach the 'cd' at 72 of the next job as well
    if (job_status[next] != 0 || job_match_count[next] != 1 || u_mem.read64(job_result_addr[next]) != 64'h1_0000_0049)
      tb_error($sformatf("next job: status 0x%04h with %0d matches, expected status 0 and rule 1 at 73",
                         job_status[next], job_match_count[next]));
  endtask

  // Cuts of the stream of interval_clip into two jobs, and each flow's jobs, the flows
  // restored from the cache first and then those restored from memory
  int clip_restore_cuts [5] = '{10, 11, 12, 24, 25};
  int clip_restore_first [10];
  int clip_restore_second [10];
  int clip_restore_third [10];

  function automatic void clip_restore_check(input string what, input int job, input int count,
                                             input int end_offset);
    logic [63:0] record;
    record = u_mem.read64(job_result_addr[job]);
    tb_note($sformatf("%s: status 0x%04h with %0d matches", what, job_status[job], job_match_count[job]));
    if (job_status[job] != 0 || job_match_count[job] != 32'(count)
        || (count > 0 && record != {32'd1, 32'(end_offset)}))
      tb_error($sformatf("%s: status 0x%04h with %0d matches, expected status 0 and %0d matches%s", what,
                         job_status[job], job_match_count[job], count,
                         (count > 0) ? $sformatf(", rule 1 at %0d", end_offset) : ""));
  endfunction

  // Intervals emptied by a class failure before the save are not carried to the flow's next
  // job, and one carried and emptied there takes no interval place

  task automatic test_clip_restore();
    ppk_ruleset rs;
    string text;
    int cuts;
    int job;
    bit valid;
    bit loss_valid;
    int slot;
    int epoch;
    int saved;
    int live;
    int tail_count;
    logic [31:0] generation;
    logic [31:0] next_offset;
    logic [31:0] loss_offset;
    logic [31:0] flow_id;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    tb_cycle_limit = 1500000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'h1C11_0002);
    track_letter_classes(rs);
    tb_rule2(rs, 1, LIT_EXACT, "ab", LIT_EXACT, "cd", 20, 200, LINK_INTERVAL, 3);
    tb_load(0, rs);

    text = "";
    for (int i = 0; i < 8; i++) text = {text, "ab."};
    text = {text, "ab"};
    for (int i = 0; i < 40; i++) text = {text, "x"};
    text = {text, "cd"};
    cuts = 5;

    // Run each flow's three jobs back to back, so the state stays in the cache
    tb_note("'ab.' eight times, 'ab', 40 'x' and 'cd' in two jobs of a flow, restored from the cache");
    for (int c = 0; c < cuts; c++) begin
      tb_set_payload(text.substr(0, clip_restore_cuts[c] - 1));
      tb_submit(c % 2, 32'(4100 + c), 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
      clip_restore_first[c] = job;
      tb_set_payload(text.substr(clip_restore_cuts[c], text.len() - 1));
      tb_submit(c % 2, 32'(4100 + c), 0, tb_slot_epoch[0], 0, 32'(clip_restore_cuts[c]), 16, job);
      clip_restore_second[c] = job;
      tb_set_payload("xxxxcdxxxx");
      tb_submit(c % 2, 32'(4100 + c), 0, tb_slot_epoch[0], 0, 32'd68, 16, job);
      clip_restore_third[c] = job;
    end
    tb_drain(100000, "the flows restored from the cache");

    // Save the first jobs, then push their contexts out of the cache
    tb_note("the same, with the first job's context pushed out of the cache and read back");
    for (int c = 0; c < cuts; c++) begin
      tb_set_payload(text.substr(0, clip_restore_cuts[c] - 1));
      tb_submit(c % 2, 32'(4110 + c), 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
      clip_restore_first[cuts + c] = job;
    end
    tb_drain(100000, "the first jobs");
    tb_note($sformatf("%0d jobs of other flows to push the contexts out", 3 * CTX_CACHE_ENTRIES));
    for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
      tb_random_payload(32, "klmnop");
      tb_submit(f % 2, 32'(4200 + f), 0, tb_slot_epoch[0], 1, 32'd0, 4, job);
    end
    tb_drain(600000, "the jobs of other flows");
    rows_flush("after the jobs of other flows");

    // Check that the context went to memory with the 'ab' entry only where the first job ends
    // in an 'ab' that no '.' has emptied, since an emptied entry is not live
    for (int c = 0; c < cuts; c++) begin
      rows_header(4110 + c, valid, loss_valid, slot, epoch, saved, generation, next_offset, loss_offset, flow_id,
                  tail_count);
      live = (text[clip_restore_cuts[c] - 1] == "b") ? 1 : 0;
      tb_note($sformatf("flow %0d cut at %0d: context valid %0d, %0d entries saved, next offset %0d", 4110 + c,
                        clip_restore_cuts[c], valid, saved, next_offset));
      if (!valid || saved != live || loss_valid || next_offset != 32'(clip_restore_cuts[c]))
        tb_error($sformatf("flow %0d: context valid %0d with %0d entries, loss %0d and next offset %0d, expected valid with %0d entries, no loss and offset %0d",
                           4110 + c, valid, saved, loss_valid, next_offset, live, clip_restore_cuts[c]));
    end

    // Read the contexts back, one miss each
    tb_perf(PERF_CTX_MISSES, misses_before);
    for (int c = 0; c < cuts; c++) begin
      tb_set_payload(text.substr(clip_restore_cuts[c], text.len() - 1));
      tb_submit(c % 2, 32'(4110 + c), 0, tb_slot_epoch[0], 0, 32'(clip_restore_cuts[c]), 16, job);
      clip_restore_second[cuts + c] = job;
    end
    tb_drain(100000, "the second jobs");
    tb_perf(PERF_CTX_MISSES, misses_after);
    tb_note($sformatf("%0d context misses for the %0d second jobs", misses_after - misses_before, cuts));
    if (misses_after - misses_before != 32'(cuts))
      tb_error($sformatf("%0d context misses for %0d second jobs, so not every context came from memory",
                         misses_after - misses_before, cuts));
    for (int c = 0; c < cuts; c++) begin
      tb_set_payload("xxxxcdxxxx");
      tb_submit(c % 2, 32'(4110 + c), 0, tb_slot_epoch[0], 0, 32'd68, 16, job);
      clip_restore_third[cuts + c] = job;
    end
    tb_drain(100000, "the third jobs");

    // Expect every job clean, with the one match in the second and third jobs
    for (int m = 0; m < 2; m++)
      for (int c = 0; c < cuts; c++) begin
        clip_restore_check($sformatf("%s, cut at %0d, bytes 0 to %0d", (m == 0) ? "cache" : "memory",
                                     clip_restore_cuts[c], clip_restore_cuts[c] - 1), clip_restore_first[m * cuts + c], 0, 0);
        clip_restore_check($sformatf("%s, cut at %0d, bytes %0d to 67", (m == 0) ? "cache" : "memory",
                                     clip_restore_cuts[c], clip_restore_cuts[c]), clip_restore_second[m * cuts + c], 1, 67);
        clip_restore_check($sformatf("%s, cut at %0d, next job", (m == 0) ? "cache" : "memory",
                                     clip_restore_cuts[c]), clip_restore_third[m * cuts + c], 1, 73);
      end
  endtask

  // The next flow's restore while the job before still holds its entries for a save that a
  // context write-back holds up
  task automatic test_restore_gate();
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    int limit;
    int usable;
    int before_job;
    int current_job;
    int next_job;
    int job;
    int lanes_used;
    string text;
    string second;
    logic [31:0] data;
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(1, 5);

    // A whole context each for the current and the next flow, and the job before's usable entries
    limit = (LANES > 1) ? 25 : 11;
    usable = (LANES > 1) ? 94 : 15;
    tb_note($sformatf("%0d rules of an upper-case literal, then zq and a letter within 3,000 bytes",
                      limit + usable));
    rs = new(32'h2E5E_0002);
    for (int r = 0; r < limit + usable; r++) begin
      rule = new(r);
      rule.add(tb_comp(LIT_EXACT, track_upper(r), 0, 0));
      comp = tb_comp(LIT_EXACT, $sformatf("zq%c", 8'("a" + r / 8)), 0, 3000);
      comp.form = LINK_INTERVAL;
      rule.add(comp);
      rs.add(rule);
    end
    tb_load(0, rs);

    // The cache takes its lowest free entry and a FLUSH writes back the lowest dirty entry
    // first, so flow 3103's context goes ahead of flow 3100's
    tb_note("flows 3103, 3100, 3101 and 3102 start in this order");
    text = "";
    for (int r = 0; r < 11; r++) text = {text, track_upper(r), "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3103, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "flow 3103 first job");
    tb_set_payload("........");
    tb_submit(0, 32'd3100, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "flow 3100 first job");
    text = "";
    for (int r = 0; r < limit; r++) text = {text, track_upper(r), "."};
    tb_set_payload(text);
    for (int flow = 3101; flow <= 3102; flow++) begin
      tb_submit(0, 32'(flow), 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
      tb_drain(20000, $sformatf("flow %0d first job", flow));
      if (job_status[job] != 0) tb_error($sformatf("flow %0d first job: status 0x%04h, expected 0", flow, job_status[job]));
    end
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);

    tb_note("flows 3103 and 3100 continue, so that their contexts are the dirty ones");
    tb_set_payload(".");
    tb_submit(0, 32'd3103, 0, tb_slot_epoch[0], 0, 32'd66, 16, job);
    tb_drain(20000, "flow 3103 second job");
    tb_set_payload("........");
    tb_submit(0, 32'd3100, 0, tb_slot_epoch[0], 0, 32'd8, 16, job);
    tb_drain(20000, "flow 3100 second job");

    // Hold the write data channel. The FLUSH reads flow 3103's 18 beats into the write
    // buffers and stops in the middle of flow 3100's context.
    tb_note("write data held, FLUSH writes back flows 3103 and 3100");
    u_mem.w_ready_pct = 0;
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    repeat (200) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) reg_write(lane_perf_reg(lane, 0), 32'd0);

    tb_note($sformatf("flow 3100 opens %0d entries, then flow 3101 continues behind it", usable));
    tb_hold_doorbell = 1;
    text = "";
    for (int i = 0; i < 40; i++) text = {text, "."};
    for (int r = limit; r < limit + usable; r++) text = {text, track_upper(r), "."};
    for (int i = 0; i < 20; i++) text = {text, "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3100, 0, tb_slot_epoch[0], 0, 32'd16, 16, before_job);
    second = "";
    for (int letter = 0; letter <= (limit - 1) / 8; letter++) second = {second, $sformatf("zq%c.", 8'("a" + letter))};
    tb_set_payload(second);
    tb_submit(0, 32'd3101, 0, tb_slot_epoch[0], 0, 32'(6 * limit), 64, current_job);
    tb_hold_doorbell = 0;
    tb_doorbells();

    // The lane has ended flow 3100's job and started its save, so it takes the next job
    repeat (6000) @(posedge clk);
    tb_note("flow 3102 continues while the save of flow 3100 waits for the write-back");
    tb_set_payload(second);
    tb_submit(0, 32'd3102, 0, tb_slot_epoch[0], 0, 32'(6 * limit), 64, next_job);
    repeat (3000) @(posedge clk);

    tb_note("write data released");
    tb_memory_stress();
    tb_drain(60000, "the three jobs");
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);

    lanes_used = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      reg_read(lane_perf_reg(lane, 0), data);
      if (data != 0) lanes_used++;
    end
    tb_note($sformatf("job before 0x%04h, current job 0x%04h with %0d matches, next job 0x%04h with %0d matches, %0d lanes scanned",
                      job_status[before_job], job_status[current_job], job_match_count[current_job],
                      job_status[next_job], job_match_count[next_job], lanes_used));
    if (lanes_used != 1)
      tb_error($sformatf("the three jobs scanned in %0d lanes, expected one", lanes_used));

    // The job before saves the first of its live entries and drops the rest
    if (job_status[before_job] != 16'h0080)
      tb_error($sformatf("job before: status 0x%04h, expected 0x0080 for its %0d live entries", job_status[before_job],
                         usable));
    if (job_status[current_job] != 0 || job_match_count[current_job] != 32'(limit))
      tb_error($sformatf("current job: status 0x%04h with %0d matches, expected 0 with %0d", job_status[current_job],
                         job_match_count[current_job], limit));
    if (job_status[next_job] != 0 || job_match_count[next_job] != 32'(limit))
      tb_error($sformatf("next job: status 0x%04h with %0d matches, expected 0 with %0d", job_status[next_job],
                         job_match_count[next_job], limit));
  endtask

  // Upper-case literal of five letters for rule r
  function automatic string track_upper(input int r);
    return $sformatf("%c%c%c%cQ", 8'("A" + (r * 7 + 3) % 26), 8'("A" + r % 26), 8'("A" + r / 26), 8'("A" + (r * 11) % 26));
  endfunction

  // Clear every lane's scan and bank counters and the largest cached switch, with the
  // engine idle
  task automatic track_lanes_clear(input string what);
    int lanes;
    lanes = LANES;
    tb_wait_idle(50000, {what, ": idle before the lane counters are cleared"});
    for (int lane = 0; lane < lanes; lane++) begin
      reg_write(lane_perf_reg(lane, LS_SCAN), 32'h0);
      reg_write(lane_perf_reg(lane, LS_BANK), 32'h0);
    end
    reg_write(perf_reg(PERF_SWITCH_MAX), 32'h0);
  endtask

  // Find the one lane that scanned since the clear, with its cycles of waiting for table
  // banks and the largest cached switch; lane_used is -1 unless exactly one lane scanned
  task automatic track_lane_scanned(input string what, output int lane_used, output logic [31:0] bank_cycles,
                                    output logic [31:0] switch_cycles);
    int lanes;
    int scanned;
    logic [31:0] count;
    lanes = LANES;
    lane_used = -1;
    scanned = 0;
    bank_cycles = 0;
    tb_wait_idle(50000, {what, ": idle before the lane counters are read"});
    for (int lane = 0; lane < lanes; lane++) begin
      reg_read(lane_perf_reg(lane, LS_SCAN), count);
      if (count != 0) begin
        scanned++;
        lane_used = lane;
        reg_read(lane_perf_reg(lane, LS_BANK), bank_cycles);
      end
    end
    tb_perf(PERF_SWITCH_MAX, switch_cycles);
    if (scanned != 1) begin
      tb_error($sformatf("%s: %0d lanes scanned, expected one", what, scanned));
      lane_used = -1;
    end
  endtask

  // A job's tracker room does not depend on the next flow's restored entries
  task automatic test_restore_reserve();
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    int b_rules;
    int a_rules;
    int a_job;
    int b_job;
    int job;
    int a_flags;
    int b_lane;
    int pair_lane;
    logic [31:0] bank_cycles;
    logic [31:0] switch_cycles;
    string text;
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(1, 5);

    // Full build 20 and 92 of 94 entries, reduced build 10 and 13 of 15
    b_rules = (LANES > 1) ? 20 : 10;
    a_rules = (LANES > 1) ? 92 : 13;
    tb_note($sformatf("%0d rules of an upper-case literal, then zq and a letter within 3,000 bytes",
                      b_rules + a_rules));
    rs = new(32'h2E5E_0001);
    for (int r = 0; r < b_rules + a_rules; r++) begin
      rule = new(r);
      rule.add(tb_comp(LIT_EXACT, track_upper(r), 0, 0));
      comp = tb_comp(LIT_EXACT, $sformatf("zq%c", 8'("a" + r / 8)), 0, 3000);
      comp.form = LINK_INTERVAL;
      rule.add(comp);
      rs.add(rule);
    end
    tb_load(0, rs);

    tb_note($sformatf("job B1 opens %0d entries and saves them", b_rules));
    track_lanes_clear("job B1");
    text = "";
    for (int r = 0; r < b_rules; r++) text = {text, track_upper(r), "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3000, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "job B1");
    if (job_status[job] != 0) tb_error($sformatf("job B1: status 0x%04h, expected 0", job_status[job]));
    track_lane_scanned("job B1", b_lane, bank_cycles, switch_cycles);
    tb_note($sformatf("job B1 ran on lane %0d, which filled the slot's tables in %0d cycles", b_lane, bank_cycles));

    // A1 ends its flow when it holds more entries than a context saves, so that only
    // the table itself can set OVERFLOW
    a_flags = (a_rules > TRACK_SAVE_LIMIT) ? 3 : 1;
    track_lanes_clear("jobs A1 and B2");
    tb_note($sformatf("job A1 opens %0d entries while job B2 waits behind it", a_rules));
    tb_hold_doorbell = 1;
    text = "";
    for (int r = b_rules; r < b_rules + a_rules; r++) text = {text, track_upper(r), "."};
    for (int i = 0; i < 200; i++) text = {text, "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3001, 0, tb_slot_epoch[0], a_flags, 32'd0, 16, a_job);
    text = "";
    for (int letter = 0; letter <= (b_rules - 1) / 8; letter++) text = {text, $sformatf("zq%c.", 8'("a" + letter))};
    tb_set_payload(text);
    tb_submit(0, 32'd3000, 0, tb_slot_epoch[0], 0, 32'(6 * b_rules), 64, b_job);
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(40000, "jobs A1 and B2");

    // Check that B2 waited in the lane that ran A1 and holds the slot's tables, and started
    // from a cached switch, which PERF[11] counts only when B2's context was in place as A1
    // ended
    track_lane_scanned("jobs A1 and B2", pair_lane, bank_cycles, switch_cycles);
    tb_note($sformatf("A1 and B2 ran on lane %0d with %0d cycles of bank waits and a cached switch of %0d cycles",
                      pair_lane, bank_cycles, switch_cycles));
    if (pair_lane != b_lane || bank_cycles != 0 || switch_cycles == 0)
      tb_error($sformatf("jobs A1 and B2: lane %0d, %0d bank wait cycles, cached switch %0d, expected lane %0d, none and above 0, so the case did not arise",
                         pair_lane, bank_cycles, switch_cycles, b_lane));

    tb_note($sformatf("A1 status 0x%04h, B2 status 0x%04h with %0d matches", job_status[a_job], job_status[b_job],
                      job_match_count[b_job]));
    if (job_status[a_job] != 0)
      tb_error($sformatf("job A1: status 0x%04h with %0d live ends, expected 0", job_status[a_job], a_rules));
    if (job_status[b_job] != 0 || job_match_count[b_job] != 32'(b_rules))
      tb_error($sformatf("job B2: status 0x%04h with %0d matches, expected 0 with %0d", job_status[b_job],
                         job_match_count[b_job], b_rules));

    tb_note("job A1 again on a new flow, with no job behind it");
    text = "";
    for (int r = b_rules; r < b_rules + a_rules; r++) text = {text, track_upper(r), "."};
    for (int i = 0; i < 200; i++) text = {text, "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3002, 0, tb_slot_epoch[0], a_flags, 32'd0, 16, a_job);
    tb_drain(20000, "job A1 alone");
    tb_note($sformatf("A1 alone status 0x%04h", job_status[a_job]));
    if (job_status[a_job] != 0)
      tb_error($sformatf("job A1 alone: status 0x%04h with %0d live ends, expected 0", job_status[a_job], a_rules));
  endtask

  // A job needs entries while the job before holds its usable entries and the lane has not
  // yet asked for that job's save, because its save unit still writes the context of the
  // job before that one
  task automatic test_restore_wait();
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    int limit;
    int usable;
    int restored;
    int opened;
    int earlier_job;
    int before_job;
    int current_job;
    int job;
    int lane_used;
    string text;
    string second;
    logic [31:0] data;
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(1, 5);

    // The current job holds fewer than its usable entries, but more than the job before leaves
    limit = (LANES > 1) ? 25 : 11;
    usable = (LANES > 1) ? 94 : 15;
    restored = (LANES > 1) ? 15 : 5;
    opened = (LANES > 1) ? 10 : 5;
    tb_note($sformatf("%0d rules of an upper-case literal, then zq and a letter within 3,000 bytes",
                      limit + usable));
    rs = new(32'h2E5E_0003);
    for (int r = 0; r < limit + usable; r++) begin
      rule = new(r);
      rule.add(tb_comp(LIT_EXACT, track_upper(r), 0, 0));
      comp = tb_comp(LIT_EXACT, $sformatf("zq%c", 8'("a" + r / 8)), 0, 3000);
      comp.form = LINK_INTERVAL;
      rule.add(comp);
      rs.add(rule);
    end
    tb_load(0, rs);

    // Start flow 3103 first, so that a FLUSH writes its context back ahead of flow 3100's
    tb_note("flows 3103, 3100 and 3101 start in this order");
    text = "";
    for (int r = 0; r < 11; r++) text = {text, track_upper(r), "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3103, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "flow 3103 first job");
    tb_set_payload("........");
    tb_submit(0, 32'd3100, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "flow 3100 first job");
    text = "";
    for (int r = 0; r < restored; r++) text = {text, track_upper(r), "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3101, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "flow 3101 first job");
    if (job_status[job] != 0) tb_error($sformatf("flow 3101 first job: status 0x%04h, expected 0", job_status[job]));
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);

    tb_note("flows 3103 and 3100 continue, so that their contexts are the dirty ones");
    tb_set_payload(".");
    tb_submit(0, 32'd3103, 0, tb_slot_epoch[0], 0, 32'd66, 16, job);
    tb_drain(20000, "flow 3103 second job");
    tb_set_payload("........");
    tb_submit(0, 32'd3100, 0, tb_slot_epoch[0], 0, 32'd8, 16, job);
    tb_drain(20000, "flow 3100 second job");

    // Hold the write data channel, so that the FLUSH stops in the middle of flow 3100's
    // context and the save of flow 3100's next job waits for it
    tb_note("write data held, FLUSH writes back flows 3103 and 3100");
    u_mem.w_ready_pct = 0;
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    repeat (200) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) reg_write(lane_perf_reg(lane, LS_SCAN), 32'd0);

    tb_note($sformatf("flow 3100 continues, then flow 3104 opens %0d entries behind it", usable));
    tb_hold_doorbell = 1;
    tb_set_payload("........");
    tb_submit(0, 32'd3100, 0, tb_slot_epoch[0], 0, 32'd16, 16, earlier_job);
    text = "";
    for (int i = 0; i < 40; i++) text = {text, "."};
    for (int r = limit; r < limit + usable; r++) text = {text, track_upper(r), "."};
    for (int i = 0; i < 20; i++) text = {text, "."};
    tb_set_payload(text);
    tb_submit(0, 32'd3104, 0, tb_slot_epoch[0], 1, 32'd0, 16, before_job);
    tb_hold_doorbell = 0;
    tb_doorbells();
    repeat (300) @(posedge clk);

    tb_note($sformatf("flow 3101 restores %0d entries and opens %0d while flow 3104 waits for its save",
                      restored, opened));
    second = "";
    for (int letter = 0; letter <= (restored - 1) / 8; letter++) second = {second, $sformatf("zq%c.", 8'("a" + letter))};
    for (int r = limit; r < limit + opened; r++) second = {second, track_upper(r), "."};
    tb_set_payload(second);
    tb_submit(0, 32'd3101, 0, tb_slot_epoch[0], 0, 32'(6 * restored), 64, current_job);
    repeat (9000) @(posedge clk);

    tb_note("write data released");
    tb_memory_stress();
    tb_drain(60000, "the three jobs");
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);

    // Check that one lane ran the three jobs
    lane_used = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      reg_read(lane_perf_reg(lane, LS_SCAN), data);
      if (data != 0) begin
        if (lane_used >= 0) tb_error("the three jobs scanned in more than one lane");
        lane_used = lane;
      end
    end
    tb_note($sformatf("flow 3100 0x%04h, job before 0x%04h, current job 0x%04h with %0d matches, lane %0d",
                      job_status[earlier_job], job_status[before_job], job_status[current_job],
                      job_match_count[current_job], lane_used));
    if (lane_used < 0) tb_error("no lane scanned the three jobs");

    // The job before saves the first of its live entries and drops the rest
    if (job_status[earlier_job] != 0)
      tb_error($sformatf("flow 3100: status 0x%04h, expected 0", job_status[earlier_job]));
    if (job_status[before_job] != 16'h0080)
      tb_error($sformatf("job before: status 0x%04h, expected 0x0080 for its %0d live entries", job_status[before_job],
                         usable));
    if (job_status[current_job] != 0 || job_match_count[current_job] != 32'(restored))
      tb_error($sformatf("current job: status 0x%04h with %0d matches, expected 0 with %0d", job_status[current_job],
                         job_match_count[current_job], restored));
  endtask
