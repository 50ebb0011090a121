// Performance measurements

  localparam logic [15:0] REG_LANE_PERF_BASE = 16'h0100;
  localparam logic [15:0] REG_LANE_PERF_STRIDE = 16'h0040;
  localparam logic [15:0] REG_CHAN_PERF_BASE = 16'h0200;
  localparam int LANE_STATE_COUNT = 9;
  localparam int CHAN_COUNT = 6;
  localparam int LS_SCAN = 0;
  localparam int LS_REPLAY = 1;
  localparam int LS_IDLE = 2;
  localparam int LS_PAYLOAD = 3;
  localparam int LS_CONTEXT = 4;
  localparam int LS_BANK = 5;
  localparam int LS_END = 6;
  localparam int LS_VERIFIER = 7;
  localparam int LS_TRACKER = 8;
  localparam int PERF_LATENCY = 180;

  // Counter values of the last perf_counters_read
  logic [31:0]     lane_count [LANES*LANE_STATE_COUNT];
  logic [31:0]     chan_count [CHAN_COUNT];
  logic [31:0]     perf_cycles;
  longint unsigned perf_clear_first;
  longint unsigned perf_clear_last;

  function automatic logic [15:0] lane_perf_reg(input int lane, input int state);
    return REG_LANE_PERF_BASE + 16'(lane) * REG_LANE_PERF_STRIDE + 16'(4 * state);
  endfunction

  function automatic string lane_state_name(input int state);
    case (state)
      LS_SCAN: return "scan";
      LS_REPLAY: return "replay";
      LS_IDLE: return "idle";
      LS_PAYLOAD: return "payload";
      LS_CONTEXT: return "context";
      LS_BANK: return "bank";
      LS_END: return "end";
      LS_VERIFIER: return "verifier";
      default: return "tracker";
    endcase
  endfunction

  function automatic string chan_name(input int channel);
    case (channel)
      0: return "descriptor";
      1: return "payload";
      2: return "context read";
      3: return "image";
      4: return "context write";
      default: return "result";
    endcase
  endfunction

  function automatic logic [31:0] lane_state_cycles(input int lane, input int state);
    return lane_count[lane*LANE_STATE_COUNT+state];
  endfunction

  // Register port handshakes: both halves of the last write, and the last read address
  longint unsigned perf_write_taken;
  longint unsigned perf_read_taken;
  bit              perf_aw_taken = 0;
  bit              perf_w_taken = 0;

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) perf_read_taken <= tb_cycle;
    if ((perf_aw_taken || (s_axil_awvalid && s_axil_awready))
        && (perf_w_taken || (s_axil_wvalid && s_axil_wready))) begin
      perf_write_taken <= tb_cycle;
      perf_aw_taken <= 0;
      perf_w_taken <= 0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) perf_aw_taken <= 1;
      if (s_axil_wvalid && s_axil_wready) perf_w_taken <= 1;
    end
  end

  // Clear and read times of PERF[0] and of each lane's idle counter
  longint unsigned perf0_cleared;
  longint unsigned perf0_read;
  longint unsigned idle_cleared [LANES];
  longint unsigned idle_read [LANES];

  // Clear PERF[0] first so that every lane counter covers a part of its span. The engine
  // is idle, so each lane counts only its idle state until the last clear.
  task automatic perf_counters_clear();
    tb_wait_idle(50000, "idle before the counters are cleared");
    perf_clear_first = tb_cycle;
    reg_write(perf_reg(PERF_CYCLES), 32'h0);
    perf0_cleared = perf_write_taken;
    for (int lane = 0; lane < LANES; lane++)
      for (int state = 0; state < LANE_STATE_COUNT; state++) begin
        reg_write(lane_perf_reg(lane, state), 32'h0);
        if (state == LS_IDLE) idle_cleared[lane] = perf_write_taken;
      end
    for (int channel = 0; channel < CHAN_COUNT; channel++)
      reg_write(REG_CHAN_PERF_BASE + 16'(4 * channel), 32'h0);
    perf_clear_last = tb_cycle;
  endtask

  // Read every counter, PERF[0] last, check that each lane's states add up and print them.
  // With the engine idle at the clear and at the read, a lane's states trail PERF[0] by
  // exactly the cycles from the PERF[0] clear to the lane's idle counter clear, and from
  // the idle counter read to the PERF[0] read. Both are taken from the register port
  // handshakes, which is exact while the engine applies writes and samples reads of every
  // counter register at the same delay after the handshake.
  task automatic perf_counters_read(input string what);
    longint unsigned read_first;
    longint unsigned skew;
    longint unsigned sum;
    longint signed offset;
    longint signed residue;
    logic [31:0] value;
    string line;
    bit any;
    tb_wait_idle(50000, {what, ": idle before the counters are read"});
    read_first = tb_cycle;
    for (int lane = 0; lane < LANES; lane++)
      for (int state = 0; state < LANE_STATE_COUNT; state++) begin
        reg_read(lane_perf_reg(lane, state), lane_count[lane*LANE_STATE_COUNT+state]);
        if (state == LS_IDLE) idle_read[lane] = perf_read_taken;
      end
    for (int channel = 0; channel < CHAN_COUNT; channel++)
      reg_read(REG_CHAN_PERF_BASE + 16'(4 * channel), chan_count[channel]);
    reg_read(perf_reg(PERF_CYCLES), perf_cycles);
    perf0_read = perf_read_taken;
    skew = (perf_clear_last - perf_clear_first) + (tb_cycle - read_first) + 16;

    any = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      sum = 0;
      line = $sformatf("%s, lane %0d:", what, lane);
      for (int state = 0; state < LANE_STATE_COUNT; state++) begin
        value = lane_state_cycles(lane, state);
        sum += value;
        line = {line, $sformatf(" %s %0d", lane_state_name(state), value)};
      end
      if (sum != 0) any = 1;
      offset = longint'(idle_cleared[lane] - perf0_cleared) + longint'(perf0_read - idle_read[lane]);
      residue = longint'(perf_cycles) - longint'(sum) - offset;
      tb_note($sformatf("%s (sum %0d, PERF[0] %0d, access offset %0d, residue %0d)", line, sum,
                        perf_cycles, offset, residue));
      if (sum > longint'(perf_cycles) || longint'(perf_cycles) - sum > skew)
        tb_error($sformatf("%s: lane %0d states add up to %0d against PERF[0] %0d, allowed skew %0d",
                           what, lane, sum, perf_cycles, skew));
      if (residue != 0)
        tb_error($sformatf("%s: lane %0d states add up to %0d, PERF[0] %0d less the access offset %0d is %0d",
                           what, lane, sum, perf_cycles, offset, longint'(perf_cycles) - offset));
    end
    line = $sformatf("%s, manager port beats:", what);
    for (int channel = 0; channel < CHAN_COUNT; channel++)
      line = {line, $sformatf(" %s %0d", chan_name(channel), chan_count[channel])};
    tb_note(line);
    if (!any) tb_error($sformatf("%s: every LANE_PERF counter reads zero", what));
  endtask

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

  // Cycle the last write address into a job's result records was accepted, or 0
  function automatic longint unsigned result_write(input int job);
    int oldest;
    int e;
    longint unsigned low;
    longint unsigned high;
    longint unsigned last;
    oldest = (u_mem.wlog_count > u_mem.LOG_SIZE) ? u_mem.wlog_count - u_mem.LOG_SIZE : 0;
    low = job_result_addr[job];
    high = low + 8 * job_written[job];
    last = 0;
    for (int i = oldest; i < u_mem.wlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.wlog_addr[e] < high && u_mem.wlog_addr[e] + 32 * (u_mem.wlog_len[e] + 1) > low
          && u_mem.wlog_accept[e] >= job_submit_cycle[job] && u_mem.wlog_accept[e] > last)
        last = u_mem.wlog_accept[e];
    end
    return last;
  endfunction

  // Read bursts checked by read_audit, and those returned ahead of an older burst
  int audit_bursts = 0;
  int audit_overtakes = 0;

  // Check the read bursts logged from index start on against the memory's rules: the first
  // beat taken no earlier than a cycle after the data is due, a burst's beats together,
  // and bursts of one ID in issue order. Count the bursts returned ahead of an older one.
  function automatic void read_audit(input string what, input int start);
    longint unsigned earliest;
    int count;
    int overtakes;
    int faults;
    int a;
    int b;
    bit ahead;
    count = u_mem.rlog_count - start;
    if (count > u_mem.LOG_SIZE) begin
      tb_error($sformatf("%s: %0d read bursts, more than the memory log holds", what, count));
      return;
    end
    overtakes = 0;
    faults = 0;
    for (int i = start; i < u_mem.rlog_count; i++) begin
      a = i % u_mem.LOG_SIZE;
      earliest = u_mem.rlog_accept[a] + longint'(u_mem.rd_lat_min) + 1;
      if (u_mem.rlog_first[a] == 0 || u_mem.rlog_last[a] == 0) begin
        faults++;
        if (faults <= 4) tb_error($sformatf("%s: read burst at 0x%0h accepted at %0d never completed", what,
                                            u_mem.rlog_addr[a], u_mem.rlog_accept[a]));
        continue;
      end
      if (u_mem.rlog_first[a] < earliest) begin
        faults++;
        if (faults <= 4) tb_error($sformatf("%s: read burst at 0x%0h accepted at %0d returned at %0d, before %0d",
                                            what, u_mem.rlog_addr[a], u_mem.rlog_accept[a], u_mem.rlog_first[a],
                                            earliest));
      end
      ahead = 0;
      for (int j = start; j < u_mem.rlog_count; j++) begin
        b = j % u_mem.LOG_SIZE;
        if (j == i || u_mem.rlog_first[b] == 0) continue;
        if (u_mem.rlog_first[b] > u_mem.rlog_first[a] && u_mem.rlog_first[b] <= u_mem.rlog_last[a]) begin
          faults++;
          if (faults <= 4) tb_error($sformatf("%s: read burst at 0x%0h started at %0d inside the burst at 0x%0h, %0d to %0d",
                                              what, u_mem.rlog_addr[b], u_mem.rlog_first[b], u_mem.rlog_addr[a],
                                              u_mem.rlog_first[a], u_mem.rlog_last[a]));
        end
        if (j < i && u_mem.rlog_id[b] == u_mem.rlog_id[a] && u_mem.rlog_first[a] <= u_mem.rlog_last[b]) begin
          faults++;
          if (faults <= 4) tb_error($sformatf("%s: read burst at 0x%0h of ID %0d returned at %0d ahead of the older one at 0x%0h",
                                              what, u_mem.rlog_addr[a], u_mem.rlog_id[a], u_mem.rlog_first[a],
                                              u_mem.rlog_addr[b]));
        end
        if (j < i && u_mem.rlog_first[a] < u_mem.rlog_first[b]) ahead = 1;
      end
      if (ahead) overtakes++;
    end
    audit_bursts += count;
    audit_overtakes += overtakes;
    tb_note($sformatf("%s: %0d read bursts, %0d returned ahead of an older burst, %0d faults", what, count,
                      overtakes, faults));
  endfunction

  function automatic void perf_report(input string name, input real value, input string unit,
                                      input string target);
    $display("PERF %s: %0.2f %s (target %s)", name, value, unit, target);
  endfunction

  // Random lower-case literal of shortest to 12 letters
  function automatic string scan_literal(input int shortest);
    string text;
    byte letter;
    text = "";
    for (int i = $urandom_range(12, shortest); i > 0; i--) begin
      letter = byte'($urandom_range(8'h7A, 8'h61));
      text = {text, string'(letter)};
    end
    return text;
  endfunction

  // Print each lane's share of every LANE_PERF state, from the last perf_counters_read
  function automatic void lane_state_shares(input string what);
    longint unsigned sum;
    string line;
    for (int lane = 0; lane < LANES; lane++) begin
      sum = 0;
      for (int state = 0; state < LANE_STATE_COUNT; state++) sum += lane_state_cycles(lane, state);
      line = $sformatf("%s, lane %0d shares:", what, lane);
      for (int state = 0; state < LANE_STATE_COUNT; state++)
        line = {line, $sformatf(" %s %0.1f%%", lane_state_name(state),
                                (sum == 0) ? 0.0 : 100.0 * real'(lane_state_cycles(lane, state)) / real'(sum))};
      tb_note(line);
    end
  endfunction

  localparam int SCAN_DRAWS = 4;

  // Set reads at 180 cycles and writes at 20, with no back-pressure, on four rings
  task automatic scan_rate_setup();
    tb_cycle_limit = 6000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.set_latency(PERF_LATENCY, PERF_LATENCY, 20, 20);
    u_mem.commit_on_b = 0;
    tb_init(4, 8);
  endtask

  // Sustained scan rate, 1,500-byte jobs over 256 flows at 180 cycles of read latency. The
  // literals are lower-case, of shortest to 12 letters. The payload is bytes 0x80 to 0xFF
  // with a rule's two literals in every other job, or for text random lower-case letters
  // with one literal in every other job, so every prefilter candidate but the planted ones
  // is a false positive of the prefilter's buckets.
  task automatic scan_rate_run(input string what, input bit text, input int shortest, output real rate);
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    string literal [2048];
    longint unsigned start;
    longint unsigned finish;
    longint unsigned bytes;
    longint unsigned match_total;
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned job_first;
    longint unsigned job_last;
    longint unsigned ramp;
    longint unsigned handshakes;
    longint unsigned done_at [768];
    longint unsigned done_bytes [768];
    longint unsigned held_at;
    longint unsigned held_bytes;
    longint unsigned steady_bytes;
    longint unsigned busy;
    real steady;
    real share;
    logic [31:0] candidates_before;
    logic [31:0] candidates_after;
    logic [31:0] confirms_before;
    logic [31:0] confirms_after;
    logic [31:0] status;
    int flows = 256;
    int rounds = 3;
    int first_job;
    int job;
    int jobs;
    int place;
    rate = 0.0;

    tb_note($sformatf("building 1,024 rules over 2,048 random lower-case literals of %0d to 12 letters", shortest));
    for (int n = 0; n < 2048; n++) begin
      bit taken;
      do begin
        literal[n] = scan_literal(shortest);
        taken = 1'b0;
        for (int m = 0; m < n; m++) begin
          taken = taken || (literal[m] == literal[n]);
        end
      end while (taken);
    end
    rs = new(32'h5CA7_0001);
    for (int r = 0; r < 1024; r++) begin
      rule = new(r);
      rule.add(tb_comp(LIT_EXACT, literal[2*r], 0, 0));
      comp = tb_comp(LIT_EXACT, literal[2*r+1], 0, 200);
      comp.form = LINK_INTERVAL;
      rule.add(comp);
      rs.add(rule);
    end

    // Invalidate the flows of a run before, whose saved contexts keep slot 0 from draining
    if (tb_slot_state[0] == SLOT_ACTIVE) begin
      tb_retire(0);
      for (int f = 0; f < flows; f++) begin
        reg_write(REG_CTX_CMD, CTX_CMD_INVALIDATE | (32'(2000 + f) << 8));
        tb_model_invalidate(32'(2000 + f));
        reg_poll(REG_STATUS, 32'h4, 32'h0, 50000, "INVALIDATE done", status);
      end
      tb_wait_slot(0, SLOT_FREE, 200000, "slot 0 free for the next ruleset");
    end
    tb_load(0, rs);

    tb_note($sformatf("%0d jobs of 1,500 bytes over %0d flows, payload %s", rounds * flows, flows,
                      text ? "of lower-case letters" : "0x80 to 0xFF"));
    tb_hold_doorbell = 1;
    first_job = int'(tb_job_serial % JOBS);
    for (int round = 0; round < rounds; round++)
      for (int f = 0; f < flows; f++) begin
        if (text) begin
          tb_random_payload(1500, "abcdefghijklmnopqrstuvwxyz");
        end else begin
          tb_payload_len = 1500;
          for (int i = 0; i < 1500; i++) tb_payload[i] = 8'($urandom_range(8'hFF, 8'h80));
        end
        if (text && (f + round) % 2 == 0) begin
          tb_plant(literal[$urandom_range(2047, 0)], $urandom_range(1488, 0));
        end else if ((f + round) % 2 == 0) begin
          int r;
          int at;
          r = $urandom_range(1023, 0);
          at = $urandom_range(1200, 0);
          tb_plant(literal[2*r], at);
          tb_plant(literal[2*r+1], at + literal[2*r].len() + $urandom_range(200, 0));
        end
        js_segments = $urandom_range(2, 1);
        submit_next(f % 4, 2000 + f, 0, 1, 16);
        js_segments = 0;
      end
    tb_hold_doorbell = 0;
    perf_counters_clear();
    tb_perf(PERF_CANDIDATES, candidates_before);
    tb_perf(PERF_CONFIRMS, confirms_before);
    // Start the count at the handshake of the first doorbell write
    start = 0;
    handshakes = perf_write_taken;
    fork
      tb_doorbells();
      begin
        wait (perf_write_taken != handshakes);
        start = perf_write_taken;
      end
    join
    tb_drain(5000000, {what, " jobs"});
    perf_counters_read(what);
    lane_state_shares(what);
    tb_perf(PERF_CANDIDATES, candidates_after);
    tb_perf(PERF_CONFIRMS, confirms_after);

    // Work out the rate, then the share of the start and the drain
    bytes = 0;
    match_total = 0;
    finish = 0;
    job_first = '1;
    job_last = 0;
    jobs = rounds * flows;
    for (int j = first_job; j < first_job + jobs; j++) begin
      job = j % JOBS;
      bytes += job_scanned[job];
      match_total += job_match_count[job];
      done_at[j-first_job] = record_write(job);
      done_bytes[j-first_job] = job_scanned[job];
      if (done_at[j-first_job] > finish) finish = done_at[j-first_job];
      payload_reads(job, first_read, last_beat);
      if (first_read < job_first) job_first = first_read;
      if (last_beat > job_last) job_last = last_beat;
    end
    if (finish <= start || job_last == 0) begin
      tb_error({what, ": no completion record or payload timing was seen"});
      return;
    end
    ramp = (job_first + PERF_LATENCY - start) + (finish - job_last);
    tb_note($sformatf("%0d bytes, %0d matches, %0d cycles from doorbell to last record", bytes,
                      match_total, finish - start));
    tb_note($sformatf("start %0d cycles to the first payload beat, drain %0d cycles after the last, %0.2f%% of the run",
                      job_first + PERF_LATENCY - start, finish - job_last,
                      100.0 * real'(ramp) / real'(finish - start)));
    if (real'(ramp) >= 0.02 * real'(finish - start))
      tb_error({what, ": start and drain take 2% or more of the measured time"});
    if (match_total * 1024 > bytes)
      tb_error($sformatf("%s: %0d matches in %0d bytes, above one per KiB", what, match_total, bytes));
    perf_report("prefilter candidates", 1024.0 * real'(candidates_after - candidates_before) / real'(bytes),
                "per KiB", "none");
    perf_report("verifier confirms", 1024.0 * real'(confirms_after - confirms_before) / real'(bytes),
                "per KiB", "none");
    for (int lane = 0; lane < LANES; lane++) begin
      busy = 0;
      for (int state = 0; state < LANE_STATE_COUNT; state++)
        if (state != LS_IDLE) busy += lane_state_cycles(lane, state);
      share = (busy == 0) ? 0.0 : 100.0 * real'(lane_state_cycles(lane, LS_VERIFIER)) / real'(busy);
      tb_note($sformatf("lane %0d: verifier held %0d of %0d busy cycles", lane,
                        lane_state_cycles(lane, LS_VERIFIER), busy));
      perf_report($sformatf("lane %0d held by the verifier, LANE_PERF state 7", lane), share,
                  "% of busy cycles", "none");
    end

    // Order the jobs by completion for the steady state
    for (int n = 1; n < jobs; n++) begin
      held_at = done_at[n];
      held_bytes = done_bytes[n];
      place = n;
      while (place > 0 && done_at[place-1] > held_at) begin
        done_at[place] = done_at[place-1];
        done_bytes[place] = done_bytes[place-1];
        place--;
      end
      done_at[place] = held_at;
      done_bytes[place] = held_bytes;
    end

    // Take the jobs completed after the first quarter, up to three quarters
    steady_bytes = 0;
    for (int n = jobs / 4; n < 3 * jobs / 4; n++) steady_bytes += done_bytes[n];
    steady = real'(steady_bytes) / real'(done_at[3*jobs/4-1] - done_at[jobs/4-1]);
    tb_note($sformatf("steady state: %0d bytes in %0d cycles, from job %0d to job %0d completed", steady_bytes,
                      done_at[3*jobs/4-1] - done_at[jobs/4-1], jobs / 4, 3 * jobs / 4));
    perf_report({what, ", steady state"}, steady, "bytes per cycle", "none");

    rate = real'(bytes) / real'(finish - start);
    perf_report(what, rate, "bytes per cycle", "at least 14");
    if (rate < 14.0) tb_error($sformatf("%s %0.2f bytes per cycle, below 14", what, rate));
  endtask

  task automatic test_perf_scan();
    real rate;
    scan_rate_setup();
    scan_rate_run("scan rate", 0, 8, rate);
  endtask

  task automatic test_perf_scan_text();
    real rate;
    scan_rate_setup();
    scan_rate_run("scan rate on text", 1, 8, rate);
  endtask

  // Literals of 4 to 7 letters fall in class 2, whose buckets test them on only three to
  // six pairs, so the rate depends on the draw of the ruleset. Run the draws of seeds
  // 4n-3 to 4n at SEED n and hold each one to the target.
  task automatic test_perf_scan_mixed();
    real rate;
    real lowest;
    int seed;
    int lowest_seed;
    scan_rate_setup();
    lowest = 0.0;
    lowest_seed = 0;
    for (int draw = 1; draw <= SCAN_DRAWS; draw++) begin
      seed = SCAN_DRAWS * (tb_seed - 1) + draw;
      tb_note($sformatf("draw %0d of %0d: ruleset and jobs from seed %0d", draw, SCAN_DRAWS, seed));
      tb_reseed(seed);
      scan_rate_run($sformatf("scan rate on text, literals of 4 to 12 letters, seed %0d", seed), 1, 4, rate);
      if (draw == 1 || rate < lowest) begin
        lowest = rate;
        lowest_seed = seed;
      end
    end
    perf_report($sformatf("scan rate on text, literals of 4 to 12 letters, lowest of %0d draws (seed %0d)",
                          SCAN_DRAWS, lowest_seed), lowest, "bytes per cycle", "at least 14");
  endtask

  // Approximate literal n of 32 bytes, a rotation of letters the filler never uses
  function automatic string switch_pattern(input int n);
    string base;
    base = "QRSTUVWXYZqrstuvwxyz0123456789KL";
    return {base.substr(4 * n, 31), base.substr(0, 4 * n - 1)};
  endfunction

  // Pattern n at distance one: a substitution, a deletion or an insertion (33 bytes)
  function automatic string switch_variant(input int n, input int kind);
    string text;
    text = switch_pattern(n);
    case (kind)
      0: return {text.substr(0, 9), "a", text.substr(11, 31)};
      1: return {text.substr(0, 19), text.substr(21, 31)};
      default: return {text.substr(0, 15), "a", text.substr(16, 31)};
    endcase
  endfunction

  // Flow switches: PERF[11] for cached contexts, LANE_PERF for uncached ones
  task automatic test_perf_switch();
    ppk_ruleset rs;
    ppk_ruleset approx_rs;
    ppk_rule rule;
    string carry [8];
    string variant;
    longint unsigned approx_matches;
    int approx_first;
    int length;
    int cut;
    logic [31:0] cached;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    logic [31:0] data;
    logic [63:0] header;
    longint unsigned worst;
    longint unsigned switch_cycles;
    int lane_used;
    int lanes_used;
    int job;
    int flow;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(20);
    u_mem.commit_on_b = 0;
    tb_init(4, 6);
    rs = tb_signature_set(16, 32'h5A17_0001);
    tb_rule2(rs, 100, LIT_EXACT, "open", LIT_EXACT, "close", 0, 3000, LINK_AUTO, -1);
    tb_rule2(rs, 101, LIT_EXACT, "from", LIT_EXACT, "to!!", 0, 40, LINK_AUTO, -1);
    for (int r = 0; r < 20; r++) begin
      rule = new(110 + r);
      rule.add(tb_spread_literal(2 * r, 0));
      rule.add(tb_spread_literal(2 * r + 1, 3000));
      rs.add(rule);
    end
    tb_load(0, rs);

    tb_note("cached switches among 8 flows, each leaving tracker entries live");
    for (int i = 0; i < 8; i++) begin
      tb_random_payload(64, "abcdefgh");
      tb_plant("open", 10);
      tb_plant("from", 40);
      submit_next(i % 4, 2500 + i, 0, 1, 16);
    end
    tb_drain(200000, "first jobs of the flows");
    reg_write(perf_reg(PERF_SWITCH_MAX), 32'h0);
    perf_counters_clear();
    tb_hold_doorbell = 1;
    for (int i = 0; i < 160; i++) begin
      tb_random_payload($urandom_range(256, 64), "abcdefgh");
      tb_plant(tb_signature(i % 16), 8);
      tb_plant("open", 24);
      tb_plant("from", tb_payload_len - 12);
      submit_next(i % 4, 2500 + i % 8, 0, 0, 16);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(2000000, "cached switch jobs");
    perf_counters_read("cached switches");
    tb_perf(PERF_SWITCH_MAX, cached);
    perf_report("cached flow switch, PERF[11]", real'(cached), "cycles", "at most 8");
    if (cached > 8) tb_error($sformatf("cached flow switch of %0d cycles, above 8", cached));

    // Every job of these flows starts by completing an approximate literal, most often an
    // insertion of 33 bytes, begun at the end of the flow's previous job
    tb_note("cached switches among 8 flows on a slot with 32-byte approximate literals");
    approx_rs = new(32'h5A17_0002);
    for (int n = 0; n < 8; n++) tb_rule1(approx_rs, 200 + n, LIT_APPROX, switch_pattern(n));
    tb_rule2(approx_rs, 100, LIT_EXACT, "open", LIT_EXACT, "close", 0, 3000, LINK_AUTO, -1);
    tb_load(1, approx_rs);
    for (int i = 0; i < 8; i++) begin
      tb_random_payload(64, "abcdefgh");
      tb_plant("open", 10);
      variant = switch_variant(i, 2);
      tb_plant(variant.substr(0, 15), 48);
      carry[i] = variant.substr(16, 32);
      submit_next(i % 4, 2540 + i, 1, 1, 64);
    end
    tb_drain(200000, "first jobs of the approximate flows");
    reg_write(perf_reg(PERF_SWITCH_MAX), 32'h0);
    perf_counters_clear();
    approx_first = int'(tb_job_serial % JOBS);
    tb_hold_doorbell = 1;
    for (int i = 0; i < 160; i++) begin
      length = $urandom_range(256, 128);
      tb_random_payload(length, "abcdefgh");
      tb_plant(carry[i % 8], 0);
      tb_plant("open", 36);
      tb_plant(switch_variant((i + 1) % 8, i % 3), 44);
      variant = switch_variant((i + 2) % 8, (i % 4 == 3) ? i % 2 : 2);
      cut = $urandom_range(variant.len() - 1, 1);
      tb_plant(variant.substr(0, cut - 1), length - cut);
      carry[i % 8] = variant.substr(cut, variant.len() - 1);
      submit_next(i % 4, 2540 + i % 8, 1, 0, 64);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(2000000, "approximate switch jobs");
    perf_counters_read("cached switches, approximate literals");
    approx_matches = 0;
    for (int j = approx_first; j < approx_first + 160; j++) approx_matches += job_match_count[j % JOBS];
    tb_note($sformatf("%0d matches in the 160 jobs", approx_matches));
    if (approx_matches < 320)
      tb_error($sformatf("only %0d matches in 160 jobs that each complete two approximate literals",
                         approx_matches));
    tb_perf(PERF_SWITCH_MAX, cached);
    perf_report("cached flow switch with 32-byte approximate literals, PERF[11]", real'(cached), "cycles",
                "at most 8");
    if (cached > 8)
      tb_error($sformatf("cached flow switch of %0d cycles with 32-byte approximate literals, above 8", cached));

    tb_note("flows with saved tracker entries, then pushed out of the cache");
    for (int i = 0; i < 8; i++) begin
      tb_random_payload(600, "abcdefgh");
      for (int r = 0; r < 20; r++) tb_plant_spread(2 * r, 100 + 20 * r);
      tb_plant("open", 560);
      tb_plant("from", 580);
      submit_next(i % 4, 2600 + i, 0, 1, 16);
    end
    tb_drain(200000, "jobs that save entries");
    for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
      tb_random_payload(64, "abcdefgh");
      tb_submit(f % 4, 32'(3000 + f), 0, tb_slot_epoch[0], 1, 32'd0, 4, job);
    end
    tb_drain(1000000, "eviction jobs");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
    for (int i = 0; i < 8; i++) begin
      header = u_mem.read64(tb_ctx_base + 1024 * (2600 + i));
      if (header[0] != 1'b1 || header[31:24] == 0)
        tb_error($sformatf("flow %0d context header 0x%016h: not valid or no entries saved", 2600 + i,
                           header));
    end

    tb_note("uncached switches: one payload beat on an idle lane, 180 cycles of read latency");
    tb_memory_fixed(PERF_LATENCY);
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      flow = 2600 + i;
      tb_payload_len = 16;
      for (int b = 0; b < 16; b++) tb_payload[b] = "a" + 8'(b % 8);
      js_raw = 1;
      js_seg_addr[0] = PAYLOAD_AREA + 64'h80_0000 + 64'(256 * i);
      js_seg_len[0] = 16;
      for (int k = 1; k < SEGMENTS; k++) js_seg_len[k] = 0;
      tb_perf(PERF_CTX_MISSES, misses_before);
      perf_counters_clear();
      submit_next(i % 4, flow, 0, 0, 4);
      tb_job_defaults();
      tb_drain(20000, "uncached switch job");
      perf_counters_read($sformatf("uncached switch, flow %0d", flow));
      tb_perf(PERF_CTX_MISSES, misses_after);
      if (misses_after != misses_before + 1)
        tb_error($sformatf("flow %0d: %0d context misses for its job, expected one", flow,
                           misses_after - misses_before));

      // Take the one lane that left idle
      lane_used = -1;
      lanes_used = 0;
      for (int lane = 0; lane < LANES; lane++)
        if (lane_state_cycles(lane, LS_SCAN) != 0) begin
          lane_used = lane;
          lanes_used++;
        end
      if (lanes_used != 1) begin
        tb_error($sformatf("flow %0d: %0d lanes scanned its one-beat job", flow, lanes_used));
        continue;
      end
      switch_cycles = lane_state_cycles(lane_used, LS_PAYLOAD) + lane_state_cycles(lane_used, LS_CONTEXT)
                      + lane_state_cycles(lane_used, LS_BANK) + lane_state_cycles(lane_used, LS_REPLAY);
      tb_note($sformatf("flow %0d on lane %0d: payload %0d, context %0d, bank %0d, replay %0d cycles",
                        flow, lane_used, lane_state_cycles(lane_used, LS_PAYLOAD),
                        lane_state_cycles(lane_used, LS_CONTEXT), lane_state_cycles(lane_used, LS_BANK),
                        lane_state_cycles(lane_used, LS_REPLAY)));
      if (switch_cycles > worst) worst = switch_cycles;
    end
    perf_report("uncached flow switch, worst of 8", real'(worst), "cycles", "at most 230");
    if (worst > 230) tb_error($sformatf("uncached flow switch of %0d cycles, above 230", worst));

    switch_matches();
  endtask

  // Cached switches between two flows a lane whose jobs end in a run of n bytes, each byte
  // ending six rule matches. At a result capacity of 0 the matches are dropped and the
  // switch is held to its target. The last run writes every match, and its switch is only
  // reported, because the lane then waits for its records.
  task automatic switch_matches();
    ppk_ruleset rs;
    string texts [6];
    int runs [5];
    int capacities [5];
    int written;
    logic [31:0] cached;
    int first;
    int job;
    tb_memory_fixed(20);
    u_mem.set_latency(20, 40, 20, 40);
    rs = new(32'h5A17_0003);
    texts = '{"z", "zz", "zzz", "zzzz", "zzzzz", "zzzzzz"};
    for (int i = 0; i < 6; i++) tb_rule1(rs, 300 + i, LIT_EXACT, texts[i]);
    tb_load(2, rs);
    tb_note("cached switches among 8 flows whose jobs end in six rule matches a byte");
    for (int i = 0; i < 8; i++) begin
      tb_payload_len = 64;
      for (int b = 0; b < 64; b++) tb_payload[b] = ".";
      submit_next(i % 4, 2560 + i, 2, 1, 0);
    end
    tb_drain(200000, "first jobs of the match run flows");
    runs = '{8, 24, 40, 64, 64};
    capacities = '{0, 0, 0, 0, 512};
    foreach (runs[r]) begin
      reg_write(perf_reg(PERF_SWITCH_MAX), 32'h0);
      perf_counters_clear();
      first = int'(tb_job_serial % JOBS);
      tb_hold_doorbell = 1;
      for (int i = 0; i < 64; i++) begin
        tb_payload_len = 300 + runs[r];
        for (int b = 0; b < 300; b++) tb_payload[b] = ".";
        for (int b = 300; b < 300 + runs[r]; b++) tb_payload[b] = "z";
        submit_next(i % 4, 2560 + i % 8, 2, 0, capacities[r]);
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(2000000, "match run switch jobs");
      perf_counters_read($sformatf("cached switches, runs of %0d z, capacity %0d", runs[r], capacities[r]));
      written = (capacities[r] < 6 * runs[r] - 15) ? capacities[r] : 6 * runs[r] - 15;
      for (int j = first; j < first + 64; j++) begin
        job = j % JOBS;
        if (job_match_count[job] != 6 * runs[r] - 15 || job_written[job] != written)
          tb_error($sformatf("run of %0d z: job %0d found %0d matches and wrote %0d, expected %0d and %0d", runs[r],
                             job, job_match_count[job], job_written[job], 6 * runs[r] - 15, written));
      end
      tb_perf(PERF_SWITCH_MAX, cached);
      if (capacities[r] != 0) begin
        perf_report($sformatf("cached flow switch, jobs ending in %0d bytes of six matches each, all %0d written, PERF[11]",
                              runs[r], written), real'(cached), "cycles", "none, records written");
        continue;
      end
      perf_report($sformatf("cached flow switch, jobs ending in %0d bytes of six matches each, PERF[11]", runs[r]),
                  real'(cached), "cycles", "at most 8");
      if (cached > 8)
        tb_error($sformatf("cached flow switch of %0d cycles with jobs ending in %0d bytes of six matches each, above 8",
                           cached, runs[r]));
    end
    tb_memory_fixed(20);
  endtask

  // Last payload beat to completion record, one job at a time, for the job sets of seeds
  // 1 to 8
  localparam int LATENCY_SEEDS = 8;
  localparam int LATENCY_TARGET = 96;
  localparam int LATENCY_SIZES = 9;
  localparam int LATENCY_FLOWS = 12;
  localparam int LATENCY_FLOW_BASE = 2800;
  localparam int LATENCY_MIXED_JOBS = 96;

  function automatic int latency_size(input int index);
    case (index)
      0: return 64;
      1: return 128;
      2: return 256;
      3: return 320;
      4: return 384;
      5: return 448;
      6: return 512;
      7: return 1024;
      default: return 1500;
    endcase
  endfunction

  function automatic int latency_segments(input int job);
    int count;
    count = 0;
    for (int k = 0; k < SEGMENTS; k++)
      if (job_seg_len[job*SEGMENTS+k] > 0) count++;
    return count;
  endfunction

  // Cycles from a finished job's last payload beat to its record's write address, or -1
  task automatic latency_of(input int job, output longint signed latency);
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned done;
    payload_reads(job, first_read, last_beat);
    done = record_write(job);
    latency = -1;
    if (done == 0 || last_beat == 0 || done <= last_beat)
      tb_error($sformatf("completion latency: no timing for job %0d (last beat %0d, record %0d)", job,
                         last_beat, done));
    else
      latency = longint'(done - last_beat);
  endtask

  // Jobs of every size and of one to four segments, each alone on an idle lane with its
  // context cached. The payload is dots, which fire no prefilter bucket, so the verifier
  // has no backlog.
  task automatic latency_idle(output longint signed worst);
    longint signed latency;
    longint signed size_worst;
    string line;
    int size_worst_segments;
    int lane_used;
    int job;
    int flow;
    int n;
    worst = 0;
    n = 0;
    for (int size = 0; size < LATENCY_SIZES; size++) begin
      size_worst = 0;
      size_worst_segments = 0;
      for (int segments = 1; segments <= SEGMENTS; segments++) begin
        flow = LATENCY_FLOW_BASE + n % 4;
        n++;
        tb_random_payload(latency_size(size), ".");
        js_segments = segments;
        perf_counters_clear();
        submit_next(0, flow, 0, 0, 16);
        tb_job_defaults();
        job = int'((tb_job_serial - 1) % JOBS);
        tb_drain(50000, "idle lane latency job");
        perf_counters_read($sformatf("%0d bytes in %0d segments", latency_size(size), segments));
        lane_used = -1;
        for (int lane = 0; lane < LANES; lane++)
          if (lane_state_cycles(lane, LS_SCAN) != 0) lane_used = lane;
        latency_of(job, latency);
        line = $sformatf("%0d bytes in %0d segments on lane %0d, flow %0d: record write address +%0d",
                         latency_size(size), latency_segments(job), lane_used, flow, latency);
        if (latency > LATENCY_TARGET) line = {line, ", above the target"};
        tb_note(line);
        if (latency > LATENCY_TARGET)
          tb_error($sformatf("completion latency of %0d cycles for %0d bytes in %0d segments on an idle lane, above %0d",
                             latency, latency_size(size), segments, LATENCY_TARGET));
        if (latency > size_worst) begin
          size_worst = latency;
          size_worst_segments = segments;
        end
      end
      perf_report($sformatf("completion latency, %0d bytes on an idle lane, worst of 1 to %0d segments (%0d)",
                            latency_size(size), SEGMENTS, size_worst_segments),
                   real'(size_worst), "cycles", "at most 96");
      if (size_worst > worst) worst = size_worst;
    end
  endtask

  // Jobs of 64 to 1,500 bytes in one to four segments over twelve flows, all lanes busy.
  // Each job is timed as soon as it completes, before a later record reuses its place in
  // the completion ring.
  task automatic latency_mixed(output longint signed worst);
    longint signed latency;
    longint signed total;
    int unsigned first_serial;
    int worst_job;
    int job;
    worst = 0;
    total = 0;
    worst_job = 0;
    first_serial = tb_job_serial;
    perf_counters_clear();
    fork
      begin
        for (int i = 0; i < LATENCY_MIXED_JOBS; i++) begin
          tb_random_payload($urandom_range(1500, 64), ".");
          js_segments = $urandom_range(SEGMENTS, 1);
          submit_next(i % 2, LATENCY_FLOW_BASE + i % LATENCY_FLOWS, 0, 0, 16);
        end
        tb_job_defaults();
      end
      begin
        for (int i = 0; i < LATENCY_MIXED_JOBS; i++) begin
          job = int'((first_serial + i) % JOBS);
          while (tb_job_serial <= first_serial + i || job_state[job] != JOB_DONE) @(posedge clk);
          latency_of(job, latency);
          tb_note($sformatf("twelve flows, job %0d: %0d bytes in %0d segments, flow %0d: record write address +%0d%s",
                            i, job_len[job], latency_segments(job), job_flow[job], latency,
                            (latency > LATENCY_TARGET) ? ", above the target" : ""));
          if (latency > LATENCY_TARGET)
            tb_error($sformatf("completion latency of %0d cycles for %0d bytes in %0d segments among twelve flows, above %0d",
                               latency, job_len[job], latency_segments(job), LATENCY_TARGET));
          if (latency > worst) begin
            worst = latency;
            worst_job = job;
          end
          total += latency;
        end
      end
    join
    tb_drain(500000, "jobs of twelve flows");
    perf_counters_read("twelve flows");
    for (int lane = 0; lane < LANES; lane++)
      if (lane_state_cycles(lane, LS_SCAN) == 0)
        tb_error($sformatf("lane %0d scanned none of the twelve flows' jobs", lane));
    perf_report($sformatf("completion latency, %0d jobs of twelve flows on four lanes, worst (%0d bytes in %0d segments)",
                          LATENCY_MIXED_JOBS, job_len[worst_job], latency_segments(worst_job)),
                real'(worst), "cycles", "at most 96");
    perf_report("completion latency, mean of the twelve flows' jobs", real'(total) / LATENCY_MIXED_JOBS, "cycles",
                "none");
  endtask

  // Jobs alone on an idle lane after other flows have pushed their contexts out of the
  // cache, in groups of four from first_group on: 64 bytes in one to four segments, then
  // 128 to 384 and 448 to 1,500 bytes. Each group's filler flows are numbered from
  // filler_group on.
  task automatic latency_uncached(input int first_group, input int filler_group, output longint signed worst);
    longint signed latency;
    logic [31:0] data;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    int size;
    int segments;
    int filler;
    int fillers;
    int log_start;
    int job;
    worst = 0;
    fillers = filler_group;
    for (int group = first_group; group < 3; group++) begin
      for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
        tb_random_payload(64, ".");
        tb_submit(f % 2, 32'(3100 + f + 3 * CTX_CACHE_ENTRIES * fillers), 0, tb_slot_epoch[0], 1, 32'd0, 4, filler);
      end
      fillers++;
      tb_drain(1000000, "jobs that push the contexts out");
      reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
      reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
      for (int f = 0; f < 4; f++) begin
        size = (group == 0) ? latency_size(0) : latency_size(4 * group - 3 + f);
        segments = (group == 0) ? f + 1 : (f + group - 1) % SEGMENTS + 1;
        tb_random_payload(size, ".");
        js_segments = segments;
        tb_perf(PERF_CTX_MISSES, misses_before);
        log_start = u_mem.rlog_count;
        submit_next(0, LATENCY_FLOW_BASE + f, 0, 0, 16);
        tb_job_defaults();
        job = int'((tb_job_serial - 1) % JOBS);
        tb_drain(50000, "uncached latency job");
        tb_perf(PERF_CTX_MISSES, misses_after);
        if (misses_after == misses_before)
          tb_error($sformatf("flow %0d hit in the context cache", LATENCY_FLOW_BASE + f));
        read_audit($sformatf("%0d bytes in %0d segments, context not cached", size, segments), log_start);
        latency_of(job, latency);
        tb_note($sformatf("%0d bytes in %0d segments, context not cached: record write address +%0d%s", size,
                          latency_segments(job), latency, (latency > LATENCY_TARGET) ? ", above the target" : ""));
        if (latency > LATENCY_TARGET)
          tb_error($sformatf("completion latency of %0d cycles for %0d bytes with the context not cached, above %0d",
                             latency, size, LATENCY_TARGET));
        if (latency > worst) worst = latency;
      end
    end
  endtask

  task automatic test_perf_latency();
    ppk_ruleset rs;
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned done;
    longint unsigned results;
    longint unsigned worst;
    longint unsigned total;
    longint unsigned seed_worst;
    longint unsigned seed_total;
    longint signed idle_worst;
    longint signed mixed_worst;
    longint signed uncached_worst;
    longint signed reordered_worst;
    logic [31:0] candidates_before;
    logic [31:0] candidates_after;
    string line;
    int worst_seed;
    int worst_job;
    int seed_worst_job;
    int job;
    int jobs = 12;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.commit_on_b = 0;
    tb_init(2, 5);
    rs = tb_signature_set(16, 32'h1A7E_0001);
    tb_load(0, rs);

    worst = 0;
    total = 0;
    worst_seed = 0;
    worst_job = 0;
    for (int seed = 1; seed <= LATENCY_SEEDS; seed++) begin
      tb_note($sformatf("job set of seed %0d: %0d jobs of 1,500 bytes on flow %0d", seed, jobs, 2700 + seed));
      tb_reseed(seed);
      seed_worst = 0;
      seed_total = 0;
      seed_worst_job = 0;
      for (int i = 0; i < jobs; i++) begin
        tb_random_payload(1500, "abcdefghijklmnop");
        if (i % 3 == 0) tb_plant(tb_signature(i % 16), $urandom_range(1400, 0));
        perf_counters_clear();
        submit_next(0, 2700 + seed, 0, i == 0, 16);
        job = int'((tb_job_serial - 1) % JOBS);
        tb_drain(50000, "latency job");
        perf_counters_read($sformatf("seed %0d, latency job %0d", seed, i));
        payload_reads(job, first_read, last_beat);
        done = record_write(job);
        results = result_write(job);
        if (done == 0 || last_beat == 0 || done <= last_beat) begin
          tb_error($sformatf("completion latency: no timing for job %0d (last beat %0d, record %0d)", job,
                             last_beat, done));
          continue;
        end
        line = $sformatf("seed %0d, job %0d: last payload beat at %0d, ", seed, i, last_beat);
        if (results != 0) line = {line, $sformatf("last result write +%0d, ", longint'(results) - longint'(last_beat))};
        else line = {line, "no result write, "};
        line = {line, $sformatf("record write address +%0d, end state", done - last_beat)};
        for (int lane = 0; lane < LANES; lane++)
          line = {line, $sformatf(" %0d", lane_state_cycles(lane, LS_END))};
        tb_note(line);
        if (done - last_beat > seed_worst) begin
          seed_worst = done - last_beat;
          seed_worst_job = i;
        end
        seed_total += done - last_beat;
      end
      tb_note($sformatf("seed %0d: worst %0d cycles (job %0d), mean %0.1f", seed, seed_worst,
                        seed_worst_job, real'(seed_total) / jobs));
      if (seed_worst > worst) begin
        worst = seed_worst;
        worst_seed = seed;
        worst_job = seed_worst_job;
      end
      total += seed_total;
    end
    perf_report($sformatf("completion latency, worst of seeds 1 to %0d (seed %0d, job %0d)", LATENCY_SEEDS,
                          worst_seed, worst_job), real'(worst), "cycles", "at most 96");
    perf_report("completion latency, mean", real'(total) / (jobs * LATENCY_SEEDS), "cycles", "at most 96");
    if (worst > LATENCY_TARGET)
      tb_error($sformatf("completion latency of %0d cycles at seed %0d, job %0d, above 96", worst, worst_seed,
                         worst_job));

    // Draw the rest from the run's seed, with write responses after 4 cycles
    tb_reseed(1000 + tb_seed);
    u_mem.set_latency(PERF_LATENCY, PERF_LATENCY, 4, 4);
    tb_perf(PERF_CANDIDATES, candidates_before);
    tb_note($sformatf("warm-up: a job of 1,500 bytes on each of %0d flows, all lanes taking the slot's tables",
                      LATENCY_FLOWS));
    perf_counters_clear();
    tb_hold_doorbell = 1;
    for (int f = 0; f < LATENCY_FLOWS; f++) begin
      tb_random_payload(1500, ".");
      submit_next(f % 2, LATENCY_FLOW_BASE + f, 0, 1, 16);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(200000, "warm-up jobs");
    perf_counters_read("warm-up");
    for (int lane = 0; lane < LANES; lane++)
      if (lane_state_cycles(lane, LS_SCAN) == 0)
        tb_error($sformatf("lane %0d scanned no warm-up job, so it may lack the slot's tables", lane));

    tb_note("one job at a time on an idle lane, flows cached, reads at 180 cycles");
    latency_idle(idle_worst);
    tb_note($sformatf("%0d jobs of %0d flows at once, reads at 180 cycles", LATENCY_MIXED_JOBS, LATENCY_FLOWS));
    latency_mixed(mixed_worst);
    tb_note("one job at a time on an idle lane, contexts pushed out of the cache");
    latency_uncached(1, 0, uncached_worst);
    perf_report("completion latency, idle lane, context not cached, worst of 8 jobs of 128 to 1,500 bytes",
                real'(uncached_worst), "cycles", "at most 96");

    // Return ready read bursts of different IDs in any order, as AXI allows
    tb_note("the same with 64-byte jobs added, ready read bursts returned in any order of IDs");
    u_mem.reorder = 1;
    latency_uncached(0, 2, reordered_worst);
    u_mem.reorder = 0;
    perf_report("completion latency, idle lane, context not cached, reads in any order of IDs, worst of 4 jobs of 64 bytes and 8 of 128 to 1,500 bytes",
                real'(reordered_worst), "cycles", "at most 96");
    tb_note($sformatf("%0d read bursts since the contexts were first pushed out, %0d returned ahead of an older burst",
                      audit_bursts, audit_overtakes));
    if (audit_overtakes == 0) tb_error("no read burst was returned ahead of an older one, so no read was reordered");
    tb_perf(PERF_CANDIDATES, candidates_after);
    tb_note($sformatf("%0d prefilter candidates since the warm-up", candidates_after - candidates_before));
    if (candidates_after != candidates_before)
      tb_error("the dot payload fired the prefilter, so the verifier may have had a backlog");
    perf_report("completion latency, worst of every job size and layout on an idle lane", real'(idle_worst),
                "cycles", "at most 96");
  endtask
