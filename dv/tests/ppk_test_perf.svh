// Performance measurements

  // First payload read accepted and last payload beat returned for a job
  task automatic payload_reads(input int job, output longint unsigned first_accept,
                               output longint unsigned last_beat);
    longint unsigned low;
    longint unsigned high;
    int oldest;
    first_accept = '1;
    last_beat = 0;
    oldest = (u_mem.rlog_count > u_mem.LOG_SIZE) ? u_mem.rlog_count - u_mem.LOG_SIZE : 0;
    for (int i = oldest; i < u_mem.rlog_count; i++) begin
      int e;
      e = i % u_mem.LOG_SIZE;
      for (int k = 0; k < n_segments; k++) begin
        low = job_seg_addr[job*SEGMENTS+k];
        high = low + job_seg_len[job*SEGMENTS+k];
        if (job_seg_len[job*SEGMENTS+k] > 0 && u_mem.rlog_addr[e] < high
            && u_mem.rlog_addr[e] + 32 * (u_mem.rlog_len[e] + 1) > low) begin
          if (u_mem.rlog_accept[e] < first_accept) first_accept = u_mem.rlog_accept[e];
          if (u_mem.rlog_last[e] > last_beat) last_beat = u_mem.rlog_last[e];
        end
      end
    end
  endtask

  // Cycle the write address of a job's completion record was accepted
  function automatic longint unsigned record_write(input int job);
    int oldest;
    int e;
    oldest = (u_mem.wlog_count > u_mem.LOG_SIZE) ? u_mem.wlog_count - u_mem.LOG_SIZE : 0;
    for (int i = u_mem.wlog_count - 1; i >= oldest; i--) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.wlog_addr[e] <= job_cpl_addr[job]
          && u_mem.wlog_addr[e] + 32 * (u_mem.wlog_len[e] + 1) > job_cpl_addr[job]
          && u_mem.wlog_accept[e] >= job_submit_cycle[job])
        return u_mem.wlog_accept[e];
    end
    return 0;
  endfunction

  function automatic void perf_report(input string name, input real value, input string unit,
                                      input string target);
    $display("PERF %s: %0.2f %s (target %s)", name, value, unit, target);
  endfunction

  // Sustained scan rate, 1,500-byte jobs over 256 flows at 180 cycles of read latency
  task automatic test_perf_scan();
    ppk_ruleset rs;
    ppk_rule rule;
    longint unsigned start;
    longint unsigned finish;
    longint unsigned bytes;
    int flows = 256;
    int rounds = 2;
    int first_job;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(180);
    u_mem.set_latency(180, 180, 20, 20);
    u_mem.commit_on_b = 0;
    tb_init(16, 6);

    tb_note("building 1,024 rules over 2,048 literals");
    rs = new(32'h5CA7_0001);
    for (int r = 0; r < 1024; r++) begin
      rule = new(r);
      rule.add(tb_spread_literal(2 * r, 0));
      rule.add(tb_spread_literal(2 * r + 1, 400));
      rs.add(rule);
    end
    tb_load(0, rs);

    tb_note($sformatf("%0d jobs of 1,500 bytes over %0d flows", rounds * flows, flows));
    tb_hold_doorbell = 1;
    first_job = int'(tb_job_serial % JOBS);
    for (int round = 0; round < rounds; round++)
      for (int f = 0; f < flows; f++) begin
        tb_random_payload(1500, "abcdefghijklmnopqrstuvwxyz ");
        if ((f + round) % 2 == 0) begin
          int r;
          int at;
          r = $urandom_range(1023, 0);
          at = $urandom_range(1400, 0);
          tb_plant_spread(2 * r, at);
          tb_plant_spread(2 * r + 1, at + 20);
        end
        submit_next(f % 16, 2000 + f, 0, round == 0, 16);
      end
    tb_hold_doorbell = 0;
    start = tb_cycle;
    tb_doorbells();
    tb_drain(3000000, "scan rate jobs");

    bytes = 0;
    finish = 0;
    for (int j = first_job; j < first_job + rounds * flows; j++) begin
      bytes += job_scanned[j % JOBS];
      if (record_write(j % JOBS) > finish) finish = record_write(j % JOBS);
    end
    if (finish <= start) begin
      tb_error("scan rate: no completion record writes were seen");
      return;
    end
    perf_report("scan rate", real'(bytes) / real'(finish - start), "bytes per cycle",
                "at least 14");
  endtask

  // Every lane on payload that fires the prefilter and verifier at each position
  task automatic test_perf_floor();
    ppk_ruleset rs;
    string parts [6];
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned done;
    real rate;
    real lowest;
    int first_job;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(180);
    u_mem.commit_on_b = 0;
    tb_init(4, 5);

    rs = new(32'hF100_0001);
    parts = '{"ab", "ba", "aba", "bab", "abab", "abababab"};
    for (int i = 0; i < 6; i++)
      tb_rule2(rs, i, LIT_EXACT, parts[i], LIT_EXACT, "zzzz", 0, 40, LINK_AUTO, -1);
    tb_load(0, rs);

    tb_hold_doorbell = 1;
    first_job = int'(tb_job_serial % JOBS);
    for (int lane = 0; lane < LANES; lane++) begin
      tb_payload_len = 4000;
      for (int i = 0; i < tb_payload_len; i++) tb_payload[i] = (i % 2) ? "b" : "a";
      submit_next(lane, 2400 + lane, 0, 1, 16);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(3000000, "lane floor jobs");

    lowest = 1.0e9;
    for (int j = first_job; j < first_job + LANES; j++) begin
      payload_reads(j % JOBS, first_read, last_beat);
      done = record_write(j % JOBS);
      if (done <= first_read) begin
        tb_error($sformatf("lane floor: no timing for job %0d", j));
        return;
      end
      rate = real'(job_scanned[j % JOBS]) / real'(done - first_read);
      if (rate < lowest) lowest = rate;
      perf_report($sformatf("lane floor, job %0d", j % JOBS), rate, "bytes per cycle", "at least 0.25");
    end
    perf_report("lane floor, lowest lane", lowest, "bytes per cycle", "at least 0.25");
  endtask

  // Flow switches: PERF[11] for cached contexts, dispatch to completion for uncached ones
  task automatic test_perf_switch();
    ppk_ruleset rs;
    logic [31:0] cached;
    longint unsigned context_read;
    longint unsigned done;
    longint unsigned worst;
    logic [63:0] ctx;
    int job;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(20);
    u_mem.commit_on_b = 0;
    tb_init(4, 6);
    rs = tb_signature_set(16, 32'h5A17_0001);
    tb_load(0, rs);

    tb_note("cached switches among 8 flows");
    for (int i = 0; i < 8; i++) begin
      tb_random_payload(64, "abcdefgh");
      submit_next(i % 4, 2500 + i, 0, 1, 16);
    end
    tb_drain(200000, "first jobs of the flows");
    reg_write(perf_reg(PERF_SWITCH_MAX), 32'h0);
    tb_hold_doorbell = 1;
    for (int i = 0; i < 160; i++) begin
      tb_random_payload($urandom_range(256, 32), "abcdefgh");
      tb_plant(tb_signature(i % 16), 8);
      submit_next(i % 4, 2500 + i % 8, 0, 0, 16);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(2000000, "cached switch jobs");
    tb_perf(PERF_SWITCH_MAX, cached);
    perf_report("cached flow switch, PERF[11]", real'(cached), "cycles", "at most 8");

    tb_note("uncached switches at 180 cycles of read latency, one job at a time");
    tb_memory_fixed(180);
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      tb_payload_len = 1;
      tb_payload[0] = "a";
      tb_submit(0, 32'(2600 + i), 0, tb_slot_epoch[0], 0, 32'd0, 4, job);
      tb_drain(20000, "uncached switch job");
      ctx = tb_ctx_base + 1024 * (2600 + i);
      context_read = 0;
      for (int k = u_mem.rlog_count - 1; k >= 0 && k >= u_mem.rlog_count - 64; k--)
        if (u_mem.rlog_addr[k % u_mem.LOG_SIZE] == ctx) context_read = u_mem.rlog_accept[k % u_mem.LOG_SIZE];
      done = record_write(job);
      if (context_read == 0 || done <= context_read) begin
        tb_error($sformatf("uncached switch: no context read seen for flow %0d", 2600 + i));
        return;
      end
      if (done - context_read > worst) worst = done - context_read;
    end
    perf_report("uncached flow switch, context read to completion of a one-byte job (upper bound)",
                real'(worst), "cycles", "at most 230");
  endtask

  // Last payload beat to completion record, one job at a time
  task automatic test_perf_latency();
    ppk_ruleset rs;
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned done;
    longint unsigned worst;
    longint unsigned total;
    int job;
    int jobs = 12;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(180);
    u_mem.commit_on_b = 0;
    tb_init(2, 5);
    rs = tb_signature_set(16, 32'h1A7E_0001);
    tb_load(0, rs);

    worst = 0;
    total = 0;
    for (int i = 0; i < jobs; i++) begin
      tb_random_payload(1500, "abcdefghijklmnop");
      if (i % 3 == 0) tb_plant(tb_signature(i % 16), $urandom_range(1400, 0));
      submit_next(0, 2700, 0, i == 0, 16);
      job = int'((tb_job_serial - 1) % JOBS);
      tb_drain(50000, "latency job");
      payload_reads(job, first_read, last_beat);
      done = record_write(job);
      if (done == 0 || last_beat == 0) begin
        tb_error($sformatf("completion latency: no timing for job %0d", job));
        return;
      end
      if (done > last_beat && done - last_beat > worst) worst = done - last_beat;
      total += (done > last_beat) ? done - last_beat : 0;
    end
    perf_report("completion latency, worst", real'(worst), "cycles", "at most 96");
    perf_report("completion latency, mean", real'(total) / jobs, "cycles", "at most 96");
  endtask
