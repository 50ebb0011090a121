// Design review rows DR-23, DR-24, DR-27 and DR-52

  localparam int ROWS_CENSUS_JOBS = 24;
  localparam int ROWS_CENSUS_RINGS = 8;
  localparam int ROWS_SAVED_MAX = 25;

  // Rule r joins spread literals 2r and 2r+1, the second up to gap_max bytes later
  function automatic ppk_ruleset rows_entry_set(input bit [31:0] key, input int rules,
                                                input int gap_max);
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component second;
    rs = new(key);
    for (int r = 0; r < rules; r++) begin
      rule = new(r);
      rule.add(tb_spread_literal(2 * r, 0));
      second = tb_spread_literal(2 * r + 1, gap_max);
      second.form = LINK_INTERVAL;
      rule.add(second);
      rs.add(rule);
    end
    for (int n = 0; n < 8; n++) tb_rule1(rs, 500 + n, LIT_EXACT, tb_signature(n));
    return rs;
  endfunction

  // Write FLUSH once idle and wait until its write-backs have landed
  task automatic rows_flush(input string what);
    logic [31:0] data;
    tb_wait_idle(200000, {what, ": idle before FLUSH"});
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h4, 32'h0, 50000, {what, ": FLUSH done"}, data);
    tb_wait_idle(50000, {what, ": idle after FLUSH"});
  endtask

  // Header fields of a flow's context in memory
  task automatic rows_header(input int flow, output bit valid, output bit loss_valid,
                             output int slot, output int epoch, output int entries,
                             output logic [31:0] generation, output logic [31:0] next_offset,
                             output logic [31:0] loss_offset, output logic [31:0] flow_id,
                             output int tail_count);
    logic [63:0] addr;
    logic [31:0] word;
    addr = tb_ctx_base + 64'd1024 * flow;
    word = u_mem.read32(addr);
    valid = word[0];
    loss_valid = word[1];
    slot = int'(word[10:8]);
    epoch = int'(word[23:16]);
    entries = int'(word[31:24]);
    generation = u_mem.read32(addr + 4);
    next_offset = u_mem.read32(addr + 8);
    loss_offset = u_mem.read32(addr + 12);
    flow_id = u_mem.read32(addr + 16);
    tail_count = int'(u_mem.read8(addr + 20));
  endtask

  // Distinct tags on the records of malformed jobs queued behind a closed write channel.
  // Every tag is taken while the records wait, so a tag that was never released is
  // missing from the count.
  task automatic rows_tag_census(input int first_flow, input string what, output int tags);
    bit seen [JOB_TAGS];
    int first;
    int entry;
    int count = ROWS_CENSUS_JOBS;
    int missing;
    for (int t = 0; t < JOB_TAGS; t++) seen[t] = 0;
    first = int'(tb_job_serial % JOBS);
    u_mem.aw_ready_pct = 0;
    tb_hold_doorbell = 1;
    for (int i = 0; i < count; i++)
      submit_malformed(i % ROWS_CENSUS_RINGS, 32'(first_flow + i), 0, 0, 0, 32'h0, 0, 0, 0, 0);
    tb_hold_doorbell = 0;
    tb_doorbells();
    wait_cycles(3000);
    u_mem.aw_ready_pct = 100;
    tb_drain(50000, what);

    // Count the tags of the records
    missing = 0;
    for (int i = 0; i < count; i++) begin
      entry = release_record_entry((first + i) % JOBS);
      if (entry < 0) missing++;
      else seen[u_mem.wlog_id[entry][CLIENT_TAG_W-1:0]] = 1;
    end
    tags = 0;
    for (int t = 0; t < JOB_TAGS; t++) tags += seen[t];
    tb_note($sformatf("%s: %0d malformed records carried %0d distinct tags of %0d", what,
                      count - missing, tags, JOB_TAGS));
    if (missing > 0) tb_error($sformatf("%s: %0d records not found in the write log", what, missing));
    if (tags != JOB_TAGS)
      tb_error($sformatf("%s: only %0d of %0d tags in use", what, tags, JOB_TAGS));
  endtask

  // DR-24: a job that ends with more live entries than a context holds sets OVERFLOW
  task automatic test_dr24();
    ppk_ruleset rs;
    int counts [8];
    int saved [8];
    bit lost [8];
    int first_job [8];
    int next_job [8];
    int cases = 8;
    int rounds = 3;
    int rules = 48;
    int length;
    int last_end;
    int flow;
    bit valid;
    bit loss_valid;
    int slot;
    int epoch;
    int entries;
    int tail_count;
    logic [31:0] generation;
    logic [31:0] next_offset;
    logic [31:0] loss_offset;
    logic [31:0] flow_id;
    logic [15:0] status;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(4, 5);
    rs = rows_entry_set(32'hD224_0001, rules, 3000);
    tb_load(0, rs);
    counts = '{24, 25, 26, 27, 30, 33, 40, 48};

    for (int round = 0; round < rounds; round++) begin
      tb_note($sformatf("round %0d: jobs that end with 24 to 48 live entries", round));

      // First components in a row, the last one ending 0 to 40 bytes before the job's end
      tb_hold_doorbell = (round == 0);
      for (int c = 0; c < cases; c++) begin
        flow = 2900 + 16 * round + c;
        length = $urandom_range(1500, 9 * counts[c] + 100);
        last_end = length - 1 - ((c % 2 == 0) ? 0 : $urandom_range(40, 1));
        tb_random_payload(length, "abcdefgh");
        for (int k = 0; k < counts[c]; k++)
          tb_plant_spread(2 * k, last_end - 7 - 9 * (counts[c] - 1 - k));
        if (counts[c] > ROWS_SAVED_MAX) js_must = 16'd1 << ST_OVERFLOW;
        submit_next(c % 4, flow, 0, 1, 16);
        tb_job_defaults();
        first_job[c] = int'((tb_job_serial - 1) % JOBS);
        if (round == 2) wait_cycles($urandom_range(200, 0));
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(400000, "jobs that end with live entries");

      // Own record, then the saved header
      rows_flush($sformatf("round %0d", round));
      for (int c = 0; c < cases; c++) begin
        flow = 2900 + 16 * round + c;
        status = job_status[first_job[c]];
        rows_header(flow, valid, loss_valid, slot, epoch, entries, generation, next_offset,
                    loss_offset, flow_id, tail_count);
        saved[c] = entries;
        lost[c] = loss_valid;
        if (status[ST_OVERFLOW] != (counts[c] > ROWS_SAVED_MAX))
          tb_error($sformatf("flow %0d ended with %0d live entries, OVERFLOW %0d in its own record",
                             flow, counts[c], status[ST_OVERFLOW]));
        if (!valid || generation != tb_generation || slot != 0 || epoch != tb_slot_epoch[0]
            || flow_id != 32'(flow) || next_offset != flow_next[flow % 1024])
          tb_error($sformatf("flow %0d context header: valid %0d generation 0x%08h slot %0d epoch %0d flow %0d next %0d, expected next %0d",
                             flow, valid, generation, slot, epoch, flow_id, next_offset,
                             flow_next[flow % 1024]));
        if (entries != ((counts[c] < ROWS_SAVED_MAX) ? counts[c] : ROWS_SAVED_MAX))
          tb_error($sformatf("flow %0d saved %0d entries of %0d live", flow, entries, counts[c]));
        if (loss_valid != (counts[c] > ROWS_SAVED_MAX)
            || (loss_valid && loss_offset != flow_next[flow % 1024] - 1))
          tb_error($sformatf("flow %0d: loss_valid %0d loss_offset %0d after %0d live entries, job ends at %0d",
                             flow, loss_valid, loss_offset, counts[c], flow_next[flow % 1024] - 1));
      end

      // Next job of each flow with every second component
      for (int c = 0; c < cases; c++) begin
        tb_random_payload(9 * counts[c] + 40, "abcdefgh");
        for (int k = 0; k < counts[c]; k++) tb_plant_spread(2 * k + 1, 10 + 9 * k);
        if (counts[c] > ROWS_SAVED_MAX) js_must = 16'd1 << ST_STATE_LOSS;
        submit_next(c % 4, 2900 + 16 * round + c, 0, 0, 64);
        tb_job_defaults();
        next_job[c] = int'((tb_job_serial - 1) % JOBS);
      end
      tb_drain(400000, "jobs that restore the entries");
      for (int c = 0; c < cases; c++) begin
        tb_note($sformatf("%0d live entries: status 0x%04h, %0d saved, loss_valid %0d; next job status 0x%04h with %0d matches",
                          counts[c], job_status[first_job[c]], saved[c], lost[c],
                          job_status[next_job[c]], job_match_count[next_job[c]]));
        if (counts[c] <= ROWS_SAVED_MAX && (job_status[next_job[c]] != 16'h0
                                            || job_match_count[next_job[c]] != 32'(counts[c])))
          tb_error($sformatf("%0d entries saved whole, next job has status 0x%04h and %0d matches",
                             counts[c], job_status[next_job[c]], job_match_count[next_job[c]]));
        if (counts[c] > ROWS_SAVED_MAX && job_match_count[next_job[c]] > ROWS_SAVED_MAX)
          tb_error($sformatf("%0d saved entries gave %0d matches", ROWS_SAVED_MAX,
                             job_match_count[next_job[c]]));
      end
    end
  endtask

  // Newest history tail of each DR-27 flow, the newest byte last
  byte unsigned rows_tail [8][64];
  int           rows_tail_count [8];

  function automatic void rows_tail_add(input int index);
    for (int i = 0; i < tb_payload_len; i++) begin
      for (int b = 0; b < 63; b++) rows_tail[index][b] = rows_tail[index][b+1];
      rows_tail[index][63] = tb_payload[i];
    end
    rows_tail_count[index] += tb_payload_len;
    if (rows_tail_count[index] > 64) rows_tail_count[index] = 64;
  endfunction

  // DR-27: after the last record and IDLE, FLUSH writes the newest context and
  // SL_COUNT no longer counts the job
  task automatic test_dr27();
    ppk_ruleset rs;
    logic [31:0] data;
    bit live [8];
    int flows = 6;
    int rounds = 40;
    int rules = 24;
    int index;
    int flow;
    int job;
    int plants;
    int kind;
    int saved;
    int counted_late = 0;
    int ended = 0;
    longint unsigned read_start;
    longint unsigned counted_from;
    longint unsigned record_at;
    longint unsigned late_most = 0;
    longint unsigned read_pairs = 0;
    longint unsigned read_cycles = 0;
    longint unsigned idle_seen;
    longint unsigned wait_least = '1;
    longint unsigned wait_most = 0;
    bit valid;
    bit loss_valid;
    int slot;
    int epoch;
    int entries;
    int tail_count;
    logic [31:0] generation;
    logic [31:0] next_offset;
    logic [31:0] loss_offset;
    logic [31:0] flow_id;
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(4, 5);
    rs = rows_entry_set(32'hD227_0001, rules, 400);
    tb_load(0, rs);
    for (int f = 0; f < flows; f++) live[f] = 0;

    for (int round = 0; round < rounds; round++) begin
      index = $urandom_range(flows - 1, 0);
      flow = 3000 + index;
      kind = live[index] ? $urandom_range(6, 0) : 0;

      // One job, its saved entries kept live to the end by first components near its end.
      // A write channel that is always ready lets the record out as early as it can go.
      if (round % 2) tb_memory_fixed($urandom_range(8, 1));
      else tb_memory_stress();
      tb_random_payload($urandom_range(2000, 16), "abcdefgh");
      plants = (tb_payload_len > 240) ? $urandom_range(rules, 0) : 0;
      for (int k = 0; k < plants; k++) tb_plant_spread(2 * k, tb_payload_len - 8 - 9 * k);
      tb_plant_spread(2 * $urandom_range(rules - 1, 0) + 1, 0);
      if (!live[index]) begin
        submit_next(round % 4, flow, 0, 1, 16);
        rows_tail_count[index] = 0;
      end else begin
        tb_submit(round % 4, 32'(flow), 0, tb_slot_epoch[0], (kind == 6) ? 2 : 0,
                  flow_next[flow % 1024], 16, job_dummy);
        flow_next[flow % 1024] += tb_payload_len;
      end
      job = int'((tb_job_serial - 1) % JOBS);
      rows_tail_add(index);
      live[index] = (kind != 6);
      if (kind == 6) ended++;

      // Read SL_COUNT and STATUS in turn until IDLE, noting the last read that still
      // counted the job
      saved = 0;
      for (int f = 0; f < flows; f++) saved += live[f];
      counted_from = 0;
      do begin
        read_start = tb_cycle;
        reg_read(sl_reg(0, SL_COUNT), data);
        if (data != 32'(saved)) counted_from = read_start;
        reg_read(REG_STATUS, data);
        read_pairs++;
        read_cycles += tb_cycle - read_start;
      end while (!data[0] && tb_cycle - job_submit_cycle[job] < 100000);
      idle_seen = tb_cycle;
      if (!data[0]) tb_error($sformatf("round %0d: no IDLE after the job of flow %0d", round, flow));

      // SL_COUNT once IDLE is seen, then FLUSH
      reg_read(sl_reg(0, SL_COUNT), data);
      if (data != 32'(saved))
        tb_error($sformatf("round %0d: SL_COUNT %0d at IDLE with %0d saved contexts", round, data,
                           saved));
      reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
      reg_poll(REG_STATUS, 32'h4, 32'h0, 50000, "FLUSH done", data);
      tb_wait_idle(50000, "idle after FLUSH");

      // Place the record write against the reads
      if (job_state[job] != JOB_DONE) begin
        tb_error($sformatf("round %0d: IDLE seen before the record of flow %0d", round, flow));
        continue;
      end
      record_at = record_write(job);
      if (idle_seen - record_at < wait_least) wait_least = idle_seen - record_at;
      if (idle_seen - record_at > wait_most) wait_most = idle_seen - record_at;
      if (counted_from > record_at) begin
        counted_late++;
        if (counted_from - record_at > late_most) late_most = counted_from - record_at;
      end

      if (!live[index]) continue;
      rows_header(flow, valid, loss_valid, slot, epoch, entries, generation, next_offset,
                  loss_offset, flow_id, tail_count);
      if (!valid || generation != tb_generation || slot != 0 || epoch != tb_slot_epoch[0]
          || flow_id != 32'(flow) || next_offset != flow_next[flow % 1024]
          || tail_count != rows_tail_count[index])
        tb_error($sformatf("round %0d: flow %0d context after FLUSH: valid %0d generation 0x%08h slot %0d epoch %0d flow %0d next %0d tail %0d, expected next %0d tail %0d",
                           round, flow, valid, generation, slot, epoch, flow_id, next_offset,
                           tail_count, flow_next[flow % 1024], rows_tail_count[index]));
      for (int b = 64 - rows_tail_count[index]; b < 64; b++)
        if (u_mem.read8(tb_ctx_base + 64'd1024 * flow + 32 + b) != rows_tail[index][b]) begin
          tb_error($sformatf("round %0d: flow %0d history tail byte %0d is 0x%02h, the stream has 0x%02h",
                             round, flow, b, u_mem.read8(tb_ctx_base + 64'd1024 * flow + 32 + b),
                             rows_tail[index][b]));
          break;
        end
    end

    tb_note($sformatf("%0d rounds, %0d with FLOW_END: IDLE read %0d to %0d cycles after the record write",
                      rounds, ended, wait_least, wait_most));
    tb_note($sformatf("SL_COUNT still counted the job after its record write in %0d rounds, by up to %0d cycles",
                      counted_late, late_most));
    tb_note($sformatf("SL_COUNT read every %0d cycles while waiting", read_cycles / read_pairs));
  endtask

  // DR-23: a record and another tag's save report in one cycle release both tags
  task automatic test_dr23();
    ppk_ruleset rs;
    logic [31:0] data;
    int flows = 12;
    int rounds = 8;
    int jobs = 96;
    int ready;
    int index;
    int flow;
    int tags;
    bit spaced;
    int lane_jobs = 0;
    int malformed_jobs = 0;
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(ROWS_CENSUS_RINGS, 6);
    rs = tb_signature_set(16, 32'hD223_0001);
    tb_rule2(rs, 100, LIT_EXACT, "left", LIT_EXACT, "right", 0, 400, LINK_AUTO, -1);
    tb_load(0, rs);

    // Measure the tags on a fresh engine
    rows_tag_census(2700, "census before the traffic", tags);
    tb_memory_stress();

    // Start every flow with one lane job. A flow keeps to one ring, so that the model
    // sees its jobs in completion order.
    for (int f = 0; f < flows; f++) begin
      tb_random_payload($urandom_range(64, 8), "abcdefgh");
      submit_next(f % ROWS_CENSUS_RINGS, 2600 + f, 0, 1, 16);
    end
    tb_drain(100000, "first jobs");

    // Mix short lane jobs, whose saves are reported after their records, with malformed
    // jobs, whose records close their tags at once
    for (int round = 0; round < rounds; round++) begin
      ready = $urandom_range(100, 15);
      spaced = round % 2;
      tb_note($sformatf("round %0d: %0d jobs over %0d flows, write channel %0d%% ready, %s", round,
                        jobs, flows, ready, spaced ? "random spacing" : "one burst"));
      u_mem.aw_ready_pct = ready;
      u_mem.w_ready_pct = ready;
      tb_hold_doorbell = !spaced;
      for (int i = 0; i < jobs; i++) begin
        index = $urandom_range(flows - 1, 0);
        flow = 2600 + index;
        if ($urandom_range(2, 0) == 0) begin
          submit_malformed(index % ROWS_CENSUS_RINGS, 32'(flow), 0, 0, 0, 32'h0, 0, 0, 0, 0);
          malformed_jobs++;
        end else begin
          tb_random_payload($urandom_range(96, 1), "abcdefgh");
          if (i % 3 == 0) tb_plant(tb_signature(i % 16), 0);
          if (i % 5 == 0) tb_plant("left", 0);
          submit_next(index % ROWS_CENSUS_RINGS, flow, 0, 0, 16);
          lane_jobs++;
        end
        if (spaced) wait_cycles($urandom_range(12, 0));
      end
      tb_hold_doorbell = 0;
      if (!spaced) tb_doorbells();
      tb_drain(400000, "mixed jobs");
      tb_wait_idle(20000, "idle after the mixed jobs");
      reg_read(sl_reg(0, SL_COUNT), data);
      tb_note($sformatf("round %0d: SL_COUNT %0d at IDLE", round, data));
      if (data != 32'(flows))
        tb_error($sformatf("round %0d: SL_COUNT %0d with %0d saved contexts and no job in flight",
                           round, data, flows));
    end
    tb_note($sformatf("%0d lane jobs and %0d malformed jobs completed", lane_jobs, malformed_jobs));

    // Measure the tags again, then end every flow and drain the slot
    tb_memory_stress();
    rows_tag_census(2800, "census after the traffic", tags);
    tb_memory_stress();
    for (int f = 0; f < flows; f++) begin
      tb_random_payload(16, "abcdefgh");
      tb_submit(f % ROWS_CENSUS_RINGS, 32'(2600 + f), 0, tb_slot_epoch[0], 2, flow_next[(2600 + f) % 1024], 16,
                job_dummy);
    end
    tb_drain(100000, "FLOW_END jobs");
    tb_wait_idle(20000, "idle after FLOW_END");
    reg_read(sl_reg(0, SL_COUNT), data);
    tb_note($sformatf("SL_COUNT %0d after every flow ended", data));
    if (data != 0) tb_error($sformatf("SL_COUNT %0d after every flow ended", data));
    tb_retire(0);
    tb_wait_slot(0, SLOT_FREE, 20000, "slot 0 FREE after RETIRE");
  endtask

  localparam int DR52_FLOWS = 10;
  localparam int DR52_CAPPED_FLOWS = 8;
  localparam int DR52_CAPPED = 20;
  localparam int DR52_LIVE = 10;
  localparam int DR52_CAP_AGE = 64;
  localparam int DR52_CLASS = 8;

  // Rule r joins spread literals 2r and 2r+1 over a gap of bytes other than 'z'
  function automatic ppk_ruleset dr52_set(input bit [31:0] key);
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component second;
    bit [15:0] bits;
    rs = new(key);
    for (int b = 0; b < 256; b++) begin
      bits = rs.byte_class(b);
      bits[DR52_CLASS] = (b != "z");
      rs.set_byte_class(b, bits);
    end
    for (int r = 0; r < DR52_CAPPED + DR52_LIVE; r++) begin
      rule = new(r);
      rule.add(tb_spread_literal(2 * r, 0));
      second = tb_spread_literal(2 * r + 1, 3000);
      second.form = LINK_INTERVAL;
      second.class_en = 1;
      second.class_id = DR52_CLASS;
      rule.add(second);
      rs.add(rule);
    end
    for (int n = 0; n < 8; n++) tb_rule1(rs, 500 + n, LIT_EXACT, tb_signature(n));
    return rs;
  endfunction

  function automatic int dr52_age(input int c);
    if (c < DR52_CAPPED_FLOWS) return DR52_CAP_AGE + c;
    return (c == DR52_CAPPED_FLOWS) ? 72 : 80;
  endfunction

  // DR-52: entries saved with their only run capped 64 to 71 positions before the job
  // end must not push the next job's save past 25 entries. Two more flows cap them 72
  // and 80 positions before the end, just past and well past that range.
  task automatic test_dr52();
    ppk_ruleset rs;
    int first_job [DR52_FLOWS];
    int second_job [DR52_FLOWS];
    int third_job [DR52_FLOWS];
    int saved_first [DR52_FLOWS];
    int saved_second [DR52_FLOWS];
    bit lost_second [DR52_FLOWS];
    int length;
    int flow;
    int age;
    bit valid;
    bit loss_valid;
    int slot;
    int epoch;
    int entries;
    int tail_count;
    logic [31:0] generation;
    logic [31:0] next_offset;
    logic [31:0] loss_offset;
    logic [31:0] flow_id;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(4, 5);
    rs = dr52_set(32'hD252_0001);
    tb_load(0, rs);

    // First jobs: 20 first components, then one 'z' 64 to 80 bytes before the end
    tb_note($sformatf("first jobs: %0d entries capped 64 to 71 positions before the end, and 72 and 80 on two more flows",
                      DR52_CAPPED));
    for (int c = 0; c < DR52_FLOWS; c++) begin
      length = 400;
      age = dr52_age(c);
      tb_random_payload(length, "abcdefgh");
      tb_plant(tb_signature(0), 10);
      for (int k = 0; k < DR52_CAPPED; k++) tb_plant_spread(2 * k, 40 + 9 * k);
      tb_payload[length-1-age] = "z";
      submit_next(c % 4, 3000 + c, 0, 1, 16);
      first_job[c] = int'((tb_job_serial - 1) % JOBS);
    end
    tb_drain(200000, "first jobs");
    rows_flush("after the first jobs");
    for (int c = 0; c < DR52_FLOWS; c++) begin
      rows_header(3000 + c, valid, loss_valid, slot, epoch, entries, generation, next_offset,
                  loss_offset, flow_id, tail_count);
      saved_first[c] = entries;
      if (job_status[first_job[c]] != 16'h0)
        tb_error($sformatf("flow %0d: first job status 0x%04h, expected clean", 3000 + c,
                           job_status[first_job[c]]));
      if (!valid || loss_valid || entries > ROWS_SAVED_MAX)
        tb_error($sformatf("flow %0d: context after the first job valid %0d loss_valid %0d with %0d entries",
                           3000 + c, valid, loss_valid, entries));
    end

    // Second jobs: ten first components that stay live, and one signature
    tb_note($sformatf("second jobs: %0d live entries, %0d with the capped ones", DR52_LIVE,
                      DR52_LIVE + DR52_CAPPED));
    for (int c = 0; c < DR52_FLOWS; c++) begin
      tb_random_payload(200, "abcdefgh");
      for (int k = 0; k < DR52_LIVE; k++) tb_plant_spread(2 * (DR52_CAPPED + k), 20 + 9 * k);
      tb_plant(tb_signature(1), 150);
      submit_next(c % 4, 3000 + c, 0, 0, 16);
      second_job[c] = int'((tb_job_serial - 1) % JOBS);
    end
    tb_drain(200000, "second jobs");
    rows_flush("after the second jobs");
    for (int c = 0; c < DR52_FLOWS; c++) begin
      rows_header(3000 + c, valid, loss_valid, slot, epoch, entries, generation, next_offset,
                  loss_offset, flow_id, tail_count);
      saved_second[c] = entries;
      lost_second[c] = loss_valid;
    end

    // Third jobs: second components of the live rules and of four capped ones
    for (int c = 0; c < DR52_FLOWS; c++) begin
      tb_random_payload(200, "abcdefgh");
      for (int k = 0; k < DR52_LIVE; k++) tb_plant_spread(2 * (DR52_CAPPED + k) + 1, 10 + 9 * k);
      for (int k = 0; k < 4; k++) tb_plant_spread(2 * k + 1, 120 + 9 * k);
      tb_plant(tb_signature(2), 170);
      submit_next(c % 4, 3000 + c, 0, 0, 32);
      third_job[c] = int'((tb_job_serial - 1) % JOBS);
    end
    tb_drain(200000, "third jobs");

    // Report the counts that show the case, then check each flow
    for (int c = 0; c < DR52_FLOWS; c++) begin
      tb_note($sformatf("flow %0d: cap %0d positions before the first job's end, %0d entries saved; second job status 0x%04h in its record at cycle %0d, %0d saved, loss_valid %0d; third job status 0x%04h with %0d matches",
                        3000 + c, dr52_age(c), saved_first[c], job_status[second_job[c]],
                        record_write(second_job[c]), saved_second[c], lost_second[c],
                        job_status[third_job[c]], job_match_count[third_job[c]]));
      if (job_status[second_job[c]] != 16'h0 || job_match_count[second_job[c]] != 1)
        tb_error($sformatf("flow %0d: second job with %0d live entries has status 0x%04h and %0d matches, expected clean with 1",
                           3000 + c, DR52_LIVE, job_status[second_job[c]], job_match_count[second_job[c]]));
      if (lost_second[c] || saved_second[c] > ROWS_SAVED_MAX)
        tb_error($sformatf("flow %0d: context after the second job has loss_valid %0d with %0d entries",
                           3000 + c, lost_second[c], saved_second[c]));
      if (job_status[third_job[c]] != 16'h0 || job_match_count[third_job[c]] != 32'(DR52_LIVE + 1))
        tb_error($sformatf("flow %0d: third job has status 0x%04h and %0d matches, expected clean with %0d",
                           3000 + c, job_status[third_job[c]], job_match_count[third_job[c]],
                           DR52_LIVE + 1));
    end
  endtask
