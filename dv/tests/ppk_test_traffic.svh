// Traffic tests

  // A ruleset of signatures and a few linked rules, used by the traffic tests
  function automatic ppk_ruleset traffic_set(input bit [31:0] key);
    ppk_ruleset rs;
    rs = tb_signature_set(40, key);
    tb_rule2(rs, 100, LIT_EXACT, "left", LIT_EXACT, "right", 0, 500, LINK_AUTO, -1);
    tb_rule2(rs, 101, LIT_NOCASE, "key=", LIT_EXACT, ";", 1, 10, LINK_AUTO, 1);
    tb_rule2(rs, 102, LIT_EXACT, "GET ", LIT_APPROX, "admin", 0, 3, LINK_AUTO, -1);
    return rs;
  endfunction

  // Random payload with planted signatures and rule parts
  function automatic void traffic_payload(input int min_len, input int max_len);
    string text;
    tb_random_payload($urandom_range(max_len, min_len), "abcdefghijklmnop ;=");
    for (int p = $urandom_range(4, 0); p > 0; p--) begin
      case ($urandom_range(4, 0))
        0: text = "left";
        1: text = "right";
        2: text = "KEY=abc;";
        3: text = "GET admn";
        default: text = tb_signature($urandom_range(39, 0));
      endcase
      tb_plant(text, $urandom_range(tb_payload_len, 0) - 2);
    end
  endfunction

  task automatic test_lanes_busy();
    ppk_ruleset rs;
    logic [31:0] jobs_done;
    logic [31:0] bytes;
    longint unsigned scanned;
    int flows = 64;
    int jobs = 400;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    tb_init(4, 6);
    rs = traffic_set(32'h1A7E_0001);
    tb_load(0, rs);

    tb_note($sformatf("%0d jobs over %0d flows on 4 rings", jobs, flows));
    reg_write(perf_reg(PERF_JOBS), 32'h0);
    reg_write(perf_reg(PERF_BYTES), 32'h0);
    for (int i = 0; i < jobs; i++) begin
      int flow;
      flow = $urandom_range(flows - 1, 0);
      traffic_payload(1, 3000);
      submit_next(flow % 4, 500 + flow, 0, flow_next[(500 + flow) % 1024] == 0, 32);
      if (i % 100 == 99) tb_note($sformatf("%0d submitted, %0d done", i + 1, tb_jobs_done));
    end
    tb_drain(5000000, "lane jobs");

    scanned = 0;
    for (int j = 0; j < int'(tb_job_serial) && j < JOBS; j++)
      if (job_state[j] == JOB_DONE) scanned += job_scanned[j];
    tb_perf(PERF_JOBS, jobs_done);
    tb_perf(PERF_BYTES, bytes);
    if (jobs_done != 32'(jobs)) tb_error($sformatf("PERF[1] is %0d after %0d jobs", jobs_done, jobs));
    if (bytes != scanned[31:0]) tb_error($sformatf("PERF[2] is %0d, records say %0d", bytes, scanned));
  endtask

  task automatic test_wrr_rings();
    ppk_ruleset rs;
    int weights [8];
    int counted [8];
    int total;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    tb_init(0, 6);
    weights = '{1, 2, 4, 8, 1, 16, 3, 0};
    for (int r = 0; r < 8; r++) tb_ring_setup(r, 7, weights[r]);
    rs = traffic_set(32'h3AA0_0001);
    tb_load(5, rs);

    tb_note("every ring backlogged, doorbells rung together");
    tb_hold_doorbell = 1;
    for (int i = 0; i < 60; i++)
      for (int r = 0; r < 8; r++) begin
        traffic_payload(64, 400);
        submit_next(r, 600 + 8 * (i % 4) + r, 5, i < 4, 16);
      end
    tb_hold_doorbell = 0;
    tb_doorbells();

    // Count completions per ring over the first half of the run
    while (tb_jobs_done < 240) @(posedge clk);
    total = 0;
    for (int r = 0; r < 8; r++) begin
      counted[r] = int'(ring_completed[r]);
      total += counted[r];
    end
    for (int r = 0; r < 8; r++)
      tb_note($sformatf("ring %0d weight %0d: %0d of the first %0d completions", r, weights[r],
                        counted[r], total));
    if (counted[5] <= counted[0])
      tb_error("the ring of weight 16 completed no more jobs than the ring of weight 1");
    tb_drain(5000000, "weighted ring jobs");
  endtask

  // Payload read errors on some jobs while other lanes run
  task automatic test_dma_error();
    ppk_ruleset rs;
    int jobs = 120;
    int faulted = 0;
    int first_job;
    int overlapped;
    longint unsigned fault_first;
    longint unsigned fault_last;
    longint unsigned other_first;
    longint unsigned other_last;
    longint unsigned short_last_read;
    int stopped;
    int short_job;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    tb_init(4, 6);
    rs = traffic_set(32'hD4A0_0001);
    tb_load(0, rs);

    first_job = int'(tb_job_serial % JOBS);
    for (int i = 0; i < jobs; i++) begin
      int flow;
      flow = $urandom_range(15, 0);
      traffic_payload(600, 4000);
      if (flow % 4 == 0 && $urandom_range(2, 0) == 0) begin
        js_mode = EXPECT_DEFER;
        js_allow = 16'd1 << ST_DMA_ERROR;
        js_must = 16'd1 << ST_DMA_ERROR;
        js_fault_resp = (faulted % 2) ? 2'b11 : 2'b10;
        faulted++;
      end
      submit_next(flow % 4, 700 + flow, 0, flow_next[(700 + flow) % 1024] == 0, 32);
      tb_job_defaults();
    end
    tb_drain(5000000, "jobs with payload errors");
    tb_note($sformatf("%0d jobs with a payload error among %0d", faulted, jobs));

    // Check that other jobs read payload while each faulted job did
    overlapped = 0;
    for (int j = first_job; j < first_job + jobs; j++) begin
      if (!job_status[j % JOBS][ST_DMA_ERROR]) continue;
      payload_reads(j % JOBS, fault_first, fault_last);
      for (int k = first_job; k < first_job + jobs; k++) begin
        if (k == j || job_status[k % JOBS][ST_DMA_ERROR] || job_flow[k % JOBS] == job_flow[j % JOBS]) continue;
        payload_reads(k % JOBS, other_first, other_last);
        if (other_first <= fault_last && other_last >= fault_first) begin
          overlapped++;
          break;
        end
      end
    end
    tb_note($sformatf("%0d faulted jobs read payload while a job of another flow did", overlapped));
    if (overlapped == 0) tb_error("no payload error came while another flow's job was reading");
    if (u_mem.rd_err_bursts < faulted)
      tb_error($sformatf("only %0d of %0d injected payload errors were read", u_mem.rd_err_bursts, faulted));

    // Stop a 1,500-byte job on its first beat, with a job of two aligned beats queued on its
    // lane. Slot 1's tables are in no lane yet, so both jobs go to the lane that fills them.
    // The short job's last read may wait for the stopped job's beats to be dropped, and no
    // longer.
    tb_note("a 1,500-byte job failing on its first beat, then a 64-byte job on the same lane");
    tb_memory_fixed(180);
    tb_load(1, rs);
    tb_hold_doorbell = 1;
    tb_random_payload(1500, "abcdefghijklmnop");
    js_segments = 1;
    js_mode = EXPECT_DEFER;
    js_allow = 16'd1 << ST_DMA_ERROR;
    js_must = 16'd1 << ST_DMA_ERROR;
    submit_next(0, 760, 1, 1, 32);
    stopped = int'((tb_job_serial - 1) % JOBS);
    u_mem.add_error(job_seg_addr[stopped*SEGMENTS], job_seg_addr[stopped*SEGMENTS] + 1, 0, 2'b10, 1);
    tb_job_defaults();
    tb_random_payload(64, "abcdefghijklmnop");
    js_raw = 1;
    js_seg_addr[0] = PAYLOAD_AREA + 64'h90_0000;
    js_seg_len[0] = 64;
    for (int k = 1; k < SEGMENTS; k++) js_seg_len[k] = 0;
    submit_next(0, 761, 1, 1, 32);
    tb_job_defaults();
    short_job = int'((tb_job_serial - 1) % JOBS);
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(100000, "stopped job and short job");
    if (!job_status[stopped][ST_DMA_ERROR]) tb_error("the 1,500-byte job was not stopped by its read error");
    payload_reads(stopped, fault_first, fault_last);
    short_last_read = 0;
    for (int i = 0; i < u_mem.rlog_count && i < u_mem.LOG_SIZE; i++)
      if (u_mem.rlog_addr[i] == js_seg_addr[0] + 32) short_last_read = u_mem.rlog_accept[i];
    tb_note($sformatf("stopped job's last beat at %0d, short job's last read accepted at %0d, %0d cycles later",
                      fault_last, short_last_read, longint'(short_last_read) - longint'(fault_last)));
    if (short_last_read == 0 || short_last_read > fault_last + 16)
      tb_error($sformatf("the short job's last read was accepted %0d cycles after the stopped job's last beat, above 16",
                         longint'(short_last_read) - longint'(fault_last)));
  endtask

  // Loads into free slots while other slots scan
  task automatic test_load_while_scan();
    ppk_ruleset sets [4];
    int jobs = 160;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    tb_init(4, 6);
    for (int s = 0; s < 4; s++) sets[s] = traffic_set(32'h10AD_0000 + 32'(s));
    tb_load(0, sets[0]);

    fork
      begin
        for (int i = 0; i < jobs; i++) begin
          int slot;
          slot = $urandom_range(3, 0);
          while (tb_slot_state[slot] != SLOT_ACTIVE) slot = (slot + 1) % 4;
          traffic_payload(100, 2000);
          submit_next(i % 4, 800 + (i % 16), slot, flow_next[(800 + i % 16) % 1024] == 0, 32);
        end
      end
      begin
        for (int s = 1; s < 4; s++) begin
          wait_cycles(3000);
          tb_note($sformatf("LOAD slot %0d while slots 0 to %0d scan", s, s - 1));
          tb_load(s, sets[s]);
        end
      end
    join
    tb_drain(5000000, "jobs during loads");
  endtask

  // A retired slot drains only once the saved contexts let go of it
  task automatic test_retire_saved();
    ppk_ruleset first;
    ppk_ruleset second;
    ppk_ruleset third;
    logic [31:0] data;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 5);
    first = traffic_set(32'h7E71_0001);
    second = traffic_set(32'h7E71_0002);
    third = traffic_set(32'h7E71_0003);
    tb_load(1, first);
    tb_load(2, second);

    tb_note("flows A, B and C save contexts on slot 1");
    for (int f = 0; f < 3; f++) begin
      traffic_payload(100, 800);
      submit_next(0, 900 + f, 1, 1, 32);
    end
    tb_drain(200000, "jobs on slot 1");

    tb_note("RETIRE slot 1");
    tb_retire(1);
    wait_cycles(500);
    reg_check(sl_reg(1, SL_STATE), SLOT_DRAINING, 32'h3, "slot 1 draining while contexts hold it");
    reg_read(sl_reg(1, SL_COUNT), data);
    if (data != 3) tb_error($sformatf("SL_COUNT of slot 1 is %0d with three saved contexts", data));
    traffic_payload(100, 300);
    submit_next(1, 903, 1, 1, 32);

    tb_note("A moves to slot 2, B restarts on slot 2");
    traffic_payload(100, 800);
    submit_next(0, 900, 2, 0, 32);
    traffic_payload(100, 800);
    submit_next(0, 901, 2, 1, 32);
    tb_drain(200000, "jobs that release slot 1");
    wait_cycles(500);
    reg_check(sl_reg(1, SL_STATE), SLOT_DRAINING, 32'h3, "slot 1 still held by flow C");

    tb_note("INVALIDATE C");
    reg_write(REG_CTX_CMD, CTX_CMD_INVALIDATE | (32'd902 << 8));
    tb_model_invalidate(32'd902);
    tb_wait_slot(1, SLOT_FREE, 50000, "slot 1 FREE");
    reg_check(sl_reg(1, SL_COUNT), 32'h0, '1, "SL_COUNT of slot 1");

    tb_note("reload slot 1 and continue A on it");
    tb_load(1, third);
    for (int i = 0; i < 3; i++) begin
      traffic_payload(100, 800);
      submit_next(0, 900 + i, 1, 0, 32);
    end
    tb_drain(200000, "jobs on the reloaded slot");
  endtask

  // Gaps, retransmissions with equal and differing bytes, and jobs wholly in the past
  task automatic test_gap_overlap();
    ppk_ruleset rs;
    byte unsigned stream [8192];
    int flow = 950;
    int next;
    int start;
    int length;
    int job;
    int known_start [6];
    int known_length [6];
    int known_changed [6][4];
    int known_count [6];
    int known_job [6];
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = traffic_set(32'h6A90_0001);
    tb_rule1(rs, 120, LIT_EXACT, "overlapword");
    tb_load(0, rs);

    for (int i = 0; i < 8192; i++) stream[i] = "a" + $urandom_range(7, 0);
    for (int p = 0; p < 8192 - 16; p += $urandom_range(300, 60)) begin
      string text;
      if (p % 2) text = "overlapword";
      else text = tb_signature(p % 40);
      for (int i = 0; i < text.len(); i++) stream[p+i] = text[i];
    end

    next = 0;
    for (int i = 0; i < 40; i++) begin
      case ($urandom_range(5, 0))
        0: start = next + $urandom_range(100, 1);
        1, 2: start = next - $urandom_range(80, 1);
        3: start = next - $urandom_range(300, 100);
        default: start = next;
      endcase
      if (start < 0) start = 0;
      length = $urandom_range(400, 1);
      if (start + length > 8000) break;
      tb_payload_len = length;
      for (int b = 0; b < length; b++) tb_payload[b] = stream[start+b];
      if ($urandom_range(3, 0) == 0 && start < next) tb_payload[$urandom_range(length - 1, 0)] = "Z";
      tb_submit(0, 32'(flow), 0, tb_slot_epoch[0], (i == 0) ? 1 : 0, 32'(start),
                32, job);
      if (start + length > next) next = start + length;
    end
    tb_drain(1000000, "gap and overlap jobs");

    // Change bytes at known offsets of retransmissions on flow 951. Only changed bytes within
    // the 64 bytes before the next expected offset, and not before the flow's restart, count.
    // The third job repeats a byte that the second changed in its trimmed part, and counts it,
    // because the first copy stays in the history.
    tb_note("retransmissions that differ from the kept tail at known offsets");
    known_start = '{0, 120, 190, 100, 1000, 990};
    known_length = '{200, 120, 60, 100, 20, 40};
    known_changed = '{'{-1, -1, -1, -1}, '{125, 136, 170, 199}, '{199, 236, -1, -1},
                      '{150, 186, 190, -1}, '{-1, -1, -1, -1}, '{995, 1000, 1019, -1}};
    known_count = '{0, 3, 2, 2, 0, 2};
    for (int k = 0; k < 6; k++) begin
      tb_payload_len = known_length[k];
      for (int b = 0; b < known_length[k]; b++) tb_payload[b] = stream[known_start[k]+b];
      for (int c = 0; c < 4; c++)
        if (known_changed[k][c] >= 0)
          tb_payload[known_changed[k][c] - known_start[k]] = ~stream[known_changed[k][c]];
      tb_submit(0, 32'(flow + 1), 0, tb_slot_epoch[0], (k == 0) ? 1 : 0, 32'(known_start[k]), 32,
                known_job[k]);
    end
    tb_drain(1000000, "retransmissions with known differing bytes");

    // Check the counts against the offsets, beside the scoreboard's check against the model
    for (int k = 0; k < 6; k++) begin
      job = known_job[k];
      if (job_mismatch[job] != known_count[k] || job_status[job][ST_OVERLAP_MISMATCH] != (known_count[k] != 0))
        tb_error($sformatf("job at %0d length %0d: overlap_mismatch %0d and flag %0d, expected %0d",
                           known_start[k], known_length[k], job_mismatch[job],
                           job_status[job][ST_OVERLAP_MISMATCH], known_count[k]));
      else
        tb_note($sformatf("job at %0d length %0d: overlap_mismatch %0d as expected", known_start[k],
                          known_length[k], job_mismatch[job]));
    end
  endtask

  task automatic test_match_limit();
    ppk_ruleset rs;
    ppk_ruleset group_rs;
    int limits [4];
    int capacities [4];
    string texts [7];
    int group_capacity [7];
    int group_written [7];
    int group_count [7];
    bit group_limited [7];
    int first;
    int job;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'h3A7C_0001);
    tb_rule1(rs, 1, LIT_EXACT, "q");
    tb_rule1(rs, 2, LIT_EXACT, "qq");
    tb_rule1(rs, 3, LIT_EXACT, "qqqq");
    tb_load(0, rs);

    limits = '{32'hFFFF_FFFF, 5, 0, 64};
    capacities = '{3, 40, 1000, 1};
    for (int l = 0; l < 4; l++) begin
      tb_note($sformatf("MATCH_LIMIT %0d", limits[l]));
      tb_set_match_limit(limits[l]);
      for (int i = 0; i < 8; i++) begin
        tb_random_payload($urandom_range(300, 20), "qqqqqqab");
        submit_next(i % 2, 960 + i, 0, 1, capacities[(i + l) % 4]);
      end
      tb_drain(500000, "match limit jobs");
    end
    tb_set_match_limit(32'hFFFF_FFFF);

    // Four rules that all end at the last byte of abcd, so that one tracker group carries
    // four matches, against limits that fall on, inside and before that group
    tb_note("four matches of one group against capacities of 0, 3, 4 and 5");
    group_rs = new(32'h3A7C_0002);
    tb_rule1(group_rs, 11, LIT_EXACT, "abcd");
    tb_rule1(group_rs, 12, LIT_EXACT, "bcd");
    tb_rule1(group_rs, 13, LIT_EXACT, "cd");
    tb_rule1(group_rs, 14, LIT_EXACT, "d");
    tb_load(1, group_rs);
    texts = '{"xyabcd", "xyabcd", "xyabcd", "xyabcd", "xyxyxy", "dxabcd", "dxabcdzz"};
    group_capacity = '{0, 3, 4, 5, 0, 4, 2};
    group_written = '{0, 3, 4, 4, 0, 4, 2};
    group_count = '{4, 4, 4, 4, 0, 5, 5};
    group_limited = '{1, 1, 0, 0, 0, 1, 1};
    first = int'(tb_job_serial % JOBS);
    for (int i = 0; i < 7; i++) begin
      tb_set_payload(texts[i]);
      submit_next(i % 2, 970 + i, 1, 1, group_capacity[i]);
    end
    tb_drain(500000, "group limit jobs");
    for (int i = 0; i < 7; i++) begin
      job = (first + i) % JOBS;
      if (job_written[job] != group_written[i] || job_match_count[job] != group_count[i]
          || job_status[job][ST_MATCH_LIMIT] != group_limited[i])
        tb_error($sformatf("%s at capacity %0d: %0d written, %0d matches, MATCH_LIMIT %0d, expected %0d, %0d and %0d",
                           texts[i], group_capacity[i], job_written[job], job_match_count[job],
                           job_status[job][ST_MATCH_LIMIT], group_written[i], group_count[i],
                           group_limited[i]));
    end
  endtask

  task automatic test_cycle_budget();
    ppk_ruleset rs;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = traffic_set(32'hB0D6_0001);
    tb_load(0, rs);

    tb_note("budget of 300 cycles on 8 KiB jobs");
    reg_write(REG_CYCLE_BUDGET, 32'd300);
    for (int i = 0; i < 6; i++) begin
      traffic_payload(8192, 8192);
      js_mode = EXPECT_DEFER;
      js_allow = 16'd1 << ST_BUDGET;
      js_must = 16'd1 << ST_BUDGET;
      submit_next((i % 3) % 2, 980 + i % 3, 0, i < 3, 32);
      tb_job_defaults();
    end
    tb_drain(1000000, "budget jobs");

    tb_note("a budget large enough, then none");
    reg_write(REG_CYCLE_BUDGET, 32'd1_000_000);
    for (int i = 0; i < 6; i++) begin
      traffic_payload(100, 2000);
      submit_next((i % 3) % 2, 980 + i % 3, 0, 0, 32);
    end
    tb_drain(1000000, "jobs within budget");
    reg_write(REG_CYCLE_BUDGET, 32'd0);
    for (int i = 0; i < 3; i++) begin
      traffic_payload(100, 2000);
      submit_next((i % 3) % 2, 980 + i % 3, 0, 0, 32);
    end
    tb_drain(1000000, "jobs without budget");
  endtask
