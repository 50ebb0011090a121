// Completion latency of new flows

  localparam int FIRST_FLOWS = 12;
  localparam int FIRST_JOBS_PER_FLOW = 3;
  localparam int FIRST_RINGS = 4;
  localparam int FIRST_FLOW_BASE = 4800;
  localparam int FIRST_WARM_FLOW_BASE = 5100;
  localparam int FIRST_EVICT_FLOW_BASE = 5200;
  localparam int FIRST_CAPACITY = 16;
  localparam int FIRST_LITERALS = 3;
  localparam int FIRST_ROUNDS = 16;
  localparam int FIRST_LATE_ROUNDS = 4;

  longint signed first_worst = 0;
  longint signed first_total = 0;
  longint signed first_lead_worst = 0;
  longint signed first_lead_total = 0;
  string         first_worst_what = "none";
  longint signed first_late_worst = 0;
  longint signed first_late_total = 0;
  string         first_late_worst_what = "none";
  int            first_evictions = 0;

  function automatic string first_literal(input int n);
    case (n)
      0: return "abcd";
      1: return "wxyz1234";
      default: return "mn";
    endcase
  endfunction

  // Fill the payload with '.' and plant a random literal in each KiB with the chance of
  // that KiB's share of the job, which gives one a KiB on average. Returns the count.
  function automatic int first_fill(input int len);
    string text;
    int plants;
    int last;
    runs_fill(len, ".");
    plants = 0;
    for (int base = 0; base < len; base += 1024) begin
      last = (base + 1024 < len) ? base + 1024 : len;
      text = first_literal($urandom_range(FIRST_LITERALS - 1, 0));
      if ($urandom_range(1023, 0) < last - base && last - base >= text.len()) begin
        tb_plant(text, $urandom_range(last - text.len(), base));
        plants++;
      end
    end
    return plants;
  endfunction

  // Payload and context bursts of a job on the manager port, as accept/first beat/last beat
  // cycles
  function automatic string first_timeline(input int job);
    string line;
    longint unsigned low;
    longint unsigned high;
    longint unsigned context_low;
    int oldest;
    int e;
    context_low = tb_ctx_base + 64'd1024 * job_flow[job];
    line = "payload";
    oldest = (u_mem.rlog_count > u_mem.LOG_SIZE) ? u_mem.rlog_count - u_mem.LOG_SIZE : 0;
    for (int i = oldest; i < u_mem.rlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      for (int k = 0; k < n_segments; k++) begin
        low = job_seg_addr[job*SEGMENTS+k];
        high = low + job_seg_len[job*SEGMENTS+k];
        if (job_seg_len[job*SEGMENTS+k] > 0 && u_mem.rlog_addr[e] < high
            && u_mem.rlog_addr[e] + 32 * (u_mem.rlog_len[e] + 1) > low)
          line = {line, $sformatf(" %0d/%0d/%0d", u_mem.rlog_accept[e], u_mem.rlog_first[e], u_mem.rlog_last[e])};
      end
    end
    line = {line, ", context"};
    for (int i = oldest; i < u_mem.rlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.rlog_accept[e] >= job_submit_cycle[job] && u_mem.rlog_addr[e] < context_low + 1024
          && u_mem.rlog_addr[e] + 32 * (u_mem.rlog_len[e] + 1) > context_low)
        line = {line, $sformatf(" %0d/%0d/%0d", u_mem.rlog_accept[e], u_mem.rlog_first[e], u_mem.rlog_last[e])};
    end
    line = {line, $sformatf(", record %0d", record_write(job))};
    return line;
  endfunction

  // Put the slot's tables in every lane with one-job flows
  task automatic first_warm_up();
    int job;
    tb_note($sformatf("warm-up: a job of 300 bytes on each of %0d one-job flows", FIRST_FLOWS));
    perf_counters_clear();
    tb_hold_doorbell = 1;
    for (int f = 0; f < FIRST_FLOWS; f++) begin
      runs_fill(300, ".");
      tb_submit(f % FIRST_RINGS, 32'(FIRST_WARM_FLOW_BASE + f), 0, tb_slot_epoch[0], 3, 32'd0, FIRST_CAPACITY, job);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(200000, "warm-up jobs");
    perf_counters_read("warm-up");
    for (int lane = 0; lane < LANES; lane++)
      if (lane_state_cycles(lane, LS_SCAN) == 0)
        tb_error($sformatf("lane %0d scanned no warm-up job, so it may lack the slot's tables", lane));
  endtask

  // Push every context out of the cache with jobs of other flows, then write them back
  task automatic first_evict();
    logic [31:0] data;
    int filler;
    tb_note($sformatf("pushing the contexts out with %0d jobs of other flows", 3 * CTX_CACHE_ENTRIES));
    for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
      runs_fill(64, ".");
      tb_submit(f % FIRST_RINGS, 32'(FIRST_EVICT_FLOW_BASE + 3 * CTX_CACHE_ENTRIES * first_evictions + f), 0,
                tb_slot_epoch[0], 1, 32'd0, 4, filler);
    end
    first_evictions++;
    tb_drain(1000000, "jobs that push the contexts out");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
  endtask

  // Twelve flows of three jobs each, started together on four rings, with contexts that
  // are not cached. With fresh set the flows are new, and otherwise the flows of the round
  // with the same number are continued. Every job is timed, and the round's figures are
  // added to the run's.
  task automatic first_round(input int round, input bit fresh);
    int lengths [FIRST_FLOWS*FIRST_JOBS_PER_FLOW];
    int plants [FIRST_FLOWS*FIRST_JOBS_PER_FLOW];
    int jobs [FIRST_FLOWS*FIRST_JOBS_PER_FLOW];
    longint signed latency;
    longint signed round_worst;
    longint signed round_total;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    string line;
    string what;
    string where;
    int flow_base;
    int log_start;
    int index;
    int job;
    flow_base = FIRST_FLOW_BASE + FIRST_FLOWS * round;
    what = $sformatf("%s round %0d", fresh ? "new" : "continued", round);
    if (fresh)
      tb_note($sformatf("%s: %0d new flows from %0d on %0d rings, %0d jobs each, contexts not cached", what,
                        FIRST_FLOWS, flow_base, FIRST_RINGS, FIRST_JOBS_PER_FLOW));
    else
      tb_note($sformatf("%s: %0d flows from %0d continued on %0d rings, %0d jobs each, contexts pushed out", what,
                        FIRST_FLOWS, flow_base, FIRST_RINGS, FIRST_JOBS_PER_FLOW));

    // Draw and queue every job, each flow's three in a row on its ring
    tb_perf(PERF_CTX_MISSES, misses_before);
    perf_counters_clear();
    log_start = u_mem.rlog_count;
    tb_hold_doorbell = 1;
    for (int f = 0; f < FIRST_FLOWS; f++)
      for (int j = 0; j < FIRST_JOBS_PER_FLOW; j++) begin
        index = f * FIRST_JOBS_PER_FLOW + j;
        lengths[index] = $urandom_range(1500, 64);
        plants[index] = first_fill(lengths[index]);
        js_segments = $urandom_range(SEGMENTS, 1);
        submit_next(f % FIRST_RINGS, flow_base + f, 0, fresh && j == 0, FIRST_CAPACITY);
        jobs[index] = int'((tb_job_serial - 1) % JOBS);
      end
    tb_job_defaults();

    // Ring every doorbell at once
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(400000, {what, " jobs"});
    perf_counters_read(what);
    tb_perf(PERF_CTX_MISSES, misses_after);
    tb_note($sformatf("%s: %0d context misses", what, misses_after - misses_before));
    if (misses_after - misses_before < FIRST_FLOWS)
      tb_error($sformatf("%s: %0d context misses, expected at least one a flow", what, misses_after - misses_before));
    read_audit(what, log_start);

    // Time every job
    round_worst = 0;
    round_total = 0;
    for (int f = 0; f < FIRST_FLOWS; f++)
      for (int j = 0; j < FIRST_JOBS_PER_FLOW; j++) begin
        index = f * FIRST_JOBS_PER_FLOW + j;
        job = jobs[index];
        latency_of(job, latency);
        where = $sformatf("flow %0d, job %0d, %0d bytes in %0d segments", flow_base + f, j + 1, lengths[index],
                          latency_segments(job));
        line = $sformatf("%s, %s, %0d literals planted, %0d matches, status 0x%04h", what, where, plants[index],
                         job_match_count[job], job_status[job]);
        line = {line, $sformatf(", record write address +%0d", latency)};
        if (latency > LATENCY_TARGET) line = {line, ", above the target"};
        tb_note(line);
        if (j == 0 || latency > LATENCY_TARGET) tb_note($sformatf("%s: %s", where, first_timeline(job)));
        if (latency > LATENCY_TARGET)
          tb_error($sformatf("completion latency of %0d cycles for %s, %s, above %0d", latency, what, where,
                             LATENCY_TARGET));
        if (latency > round_worst) round_worst = latency;
        round_total += latency;
        if (fresh) begin
          if (latency > first_worst) begin
            first_worst = latency;
            first_worst_what = where;
          end
          first_total += latency;
          if (j == 0) begin
            if (latency > first_lead_worst) first_lead_worst = latency;
            first_lead_total += latency;
          end
        end else begin
          if (latency > first_late_worst) begin
            first_late_worst = latency;
            first_late_worst_what = where;
          end
          first_late_total += latency;
        end
      end
    tb_note($sformatf("%s: worst %0d cycles, mean %0.1f", what, round_worst,
                      real'(round_total) / (FIRST_FLOWS * FIRST_JOBS_PER_FLOW)));
  endtask

  task automatic test_perf_latency_first();
    ppk_ruleset rs;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.set_latency(PERF_LATENCY, PERF_LATENCY, 4, 4);
    u_mem.commit_on_b = 0;

    // Return ready read bursts of different IDs in any order, as AXI allows. Beats of a
    // burst stay together and write responses stay in order.
    u_mem.reorder = 1;
    tb_init(FIRST_RINGS, 5);

    // Load the one-component rules
    tb_note("loading abcd, wxyz1234 and mn in slot 0, reads at 180 cycles in any order of IDs, writes at 4");
    rs = new(32'hF125_0001);
    for (int n = 0; n < FIRST_LITERALS; n++) tb_rule1(rs, n + 1, LIT_EXACT, first_literal(n));
    tb_load(0, rs);
    first_warm_up();

    for (int round = 0; round < FIRST_ROUNDS; round++) first_round(round, 1);

    // Continue the flows of the first rounds after pushing their contexts out
    for (int round = 0; round < FIRST_LATE_ROUNDS; round++) begin
      first_evict();
      first_round(round, 0);
    end

    // Report the worst and the mean
    perf_report($sformatf("completion latency, first jobs of %0d new flows in %0d rounds, worst", FIRST_FLOWS,
                          FIRST_ROUNDS), real'(first_lead_worst), "cycles", "at most 96");
    perf_report("completion latency, mean of the first jobs", real'(first_lead_total) / (FIRST_FLOWS * FIRST_ROUNDS),
                "cycles", "none");
    perf_report($sformatf("completion latency, every job of the new flows, worst (%s)", first_worst_what),
                real'(first_worst), "cycles", "at most 96");
    perf_report("completion latency, mean of every job of the new flows",
                real'(first_total) / (FIRST_FLOWS * FIRST_JOBS_PER_FLOW * FIRST_ROUNDS), "cycles", "none");
    perf_report($sformatf("completion latency, flows continued with contexts pushed out, worst (%s)",
                          first_late_worst_what), real'(first_late_worst), "cycles", "at most 96");
    perf_report("completion latency, mean of the continued flows' jobs",
                real'(first_late_total) / (FIRST_FLOWS * FIRST_JOBS_PER_FLOW * FIRST_LATE_ROUNDS), "cycles", "none");
    tb_note($sformatf("%0d read bursts, %0d returned ahead of an older burst", audit_bursts, audit_overtakes));
    if (audit_overtakes == 0) tb_error("no read burst was returned ahead of an older one, so no read was reordered");
  endtask
