// Design review rows DR-23, DR-24 and DR-27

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
