// Job submission and completion collection

  localparam int JOBS = 16384;
  localparam int FLOWS = 1 << FLOW_W;
  localparam int PAYLOAD_MAX = 4 * 65536;
  localparam logic [7:0] RESULT_MARK = 8'hA5;

  localparam int JOB_FREE = 0;
  localparam int JOB_PENDING = 1;
  localparam int JOB_DONE = 2;
  localparam int JOB_ABANDONED = 3;

  localparam int EXPECT_MODEL = 0;
  localparam int EXPECT_DEFER = 1;
  localparam int EXPECT_NONE = 2;

  localparam logic [15:0] ST_INJECTED = (16'd1 << ST_DMA_ERROR) | (16'd1 << ST_CTX_ERROR) |
                                        (16'd1 << ST_RESULT_ERROR) | (16'd1 << ST_BUDGET);

  // Payload of the next job, and optional raw segments
  byte unsigned    tb_payload [PAYLOAD_MAX];
  int              tb_payload_len = 0;
  int              js_segments = 0;
  bit              js_raw = 0;
  logic [63:0]     js_seg_addr [SEGMENTS];
  int              js_seg_len [SEGMENTS];
  int              js_mode = EXPECT_MODEL;
  logic [15:0]     js_allow = '0;
  logic [15:0]     js_must = '0;
  logic [1:0]      js_fault_resp = 2'b00;
  logic [63:0]     js_result_addr = '0;
  bit              tb_hold_doorbell = 0;

  // Job table, indexed by the low bits of the cookie
  int              job_state [JOBS];
  int              job_ring [JOBS];
  logic [31:0]     job_flow [JOBS];
  int              job_slot [JOBS];
  int              job_epoch [JOBS];
  int              job_flags [JOBS];
  logic [31:0]     job_offset [JOBS];
  int              job_len [JOBS];
  int              job_capacity [JOBS];
  logic [63:0]     job_result_addr [JOBS];
  logic [63:0]     job_cookie [JOBS];
  int              job_prev [JOBS];
  int              job_reason [JOBS];
  int              job_mode [JOBS];
  logic [15:0]     job_allow [JOBS];
  logic [15:0]     job_must [JOBS];
  logic [63:0]     job_seg_addr [JOBS*SEGMENTS];
  int              job_seg_len [JOBS*SEGMENTS];
  longint unsigned job_submit_cycle [JOBS];
  logic [15:0]     job_status [JOBS];
  int unsigned     job_match_count [JOBS];
  int unsigned     job_written [JOBS];
  int unsigned     job_scanned [JOBS];
  int unsigned     job_mismatch [JOBS];
  int              job_cpl_reason [JOBS];
  logic [63:0]     job_cpl_addr [JOBS];
  int              flow_last_job [FLOWS];

  int unsigned     tb_job_serial = 0;
  int              tb_jobs_pending = 0;
  int              tb_jobs_done = 0;
  bit              tb_collector_running = 0;
  longint unsigned tb_payload_next = 0;
  longint unsigned tb_result_next = 0;
  logic [31:0]     tb_match_limit = 32'hFFFF_FFFF;

  // Slot view of the testbench, for the expected descriptor check
  int              tb_slot_state [SLOTS];
  int              tb_slot_epoch [SLOTS];

  // Results of the completion being checked
  logic [31:0]     tb_result_end [65536];
  logic [15:0]     tb_result_rule [65536];

  // Clear the tables, which may start random
  initial begin
    for (int j = 0; j < JOBS; j++) job_state[j] = JOB_FREE;
    for (int f = 0; f < FLOWS; f++) flow_last_job[f] = 0;
    for (int s = 0; s < SLOTS; s++) begin
      tb_slot_state[s] = SLOT_FREE;
      tb_slot_epoch[s] = 0;
    end
  end

  function automatic logic [63:0] tb_alloc_payload(input int len);
    logic [63:0] addr;
    if (tb_payload_next + len + 512 > PAYLOAD_SPAN) tb_payload_next = 0;
    addr = PAYLOAD_AREA + tb_payload_next + $urandom_range(255, 0);
    tb_payload_next = (tb_payload_next + len + 511) & ~64'd255;
    return addr;
  endfunction

  function automatic logic [63:0] tb_alloc_result(input int capacity);
    logic [63:0] addr;
    if (tb_result_next + 8 * capacity + 128 > RESULT_SPAN) tb_result_next = 0;
    addr = RESULT_AREA + tb_result_next + 8 * $urandom_range(3, 0);
    tb_result_next = (tb_result_next + 8 * capacity + 127) & ~64'd63;
    return addr;
  endfunction

  // Copy payload bytes into memory, a word at a time where aligned
  function automatic void tb_write_bytes(input logic [63:0] addr, input int first, input int len);
    logic [255:0] word;
    int i;
    i = 0;
    while (i < len) begin
      if (addr[4:0] + 0 == 0 && len - i >= 32) begin
        for (int b = 0; b < 32; b++) word[8*b+:8] = tb_payload[first+i+b];
        u_mem.write_word(addr, word, '1);
        addr += 32;
        i += 32;
      end else begin
        u_mem.write8(addr, tb_payload[first+i]);
        addr++;
        i++;
      end
    end
  endfunction

  // Split the payload into one to four segments at random places
  function automatic void tb_place_segments(input int job);
    int count;
    int cut [SEGMENTS+1];
    int first;
    for (int k = 0; k < SEGMENTS; k++) begin
      job_seg_addr[job*SEGMENTS+k] = '0;
      job_seg_len[job*SEGMENTS+k] = 0;
    end
    if (js_raw) begin
      first = 0;
      for (int k = 0; k < n_segments; k++) begin
        job_seg_addr[job*SEGMENTS+k] = js_seg_addr[k];
        job_seg_len[job*SEGMENTS+k] = js_seg_len[k];
        if (js_seg_len[k] > 0 && first < tb_payload_len)
          tb_write_bytes(js_seg_addr[k], first, (js_seg_len[k] < tb_payload_len - first)
                                                ? js_seg_len[k] : tb_payload_len - first);
        first += js_seg_len[k];
      end
      return;
    end
    count = (js_segments > 0) ? js_segments : $urandom_range(SEGMENTS, 1);
    if (count > tb_payload_len) count = (tb_payload_len > 0) ? tb_payload_len : 1;
    while (tb_payload_len > 65535 * count) count++;
    cut[0] = 0;
    cut[count] = tb_payload_len;
    for (int k = 1; k < count; k++) cut[k] = tb_payload_len * k / count;
    if (count > 1 && js_segments == 0)
      for (int k = 1; k < count; k++) begin
        int low;
        int high;
        low = cut[k-1] + 1;
        high = cut[k+1] - 1;
        if (high > low + 65535) high = low + 65535;
        if (high >= low) cut[k] = $urandom_range(high, low);
        if (cut[k] - cut[k-1] > 65535) cut[k] = cut[k-1] + 65535;
      end
    for (int k = 0; k < count; k++) begin
      job_seg_len[job*SEGMENTS+k] = cut[k+1] - cut[k];
      job_seg_addr[job*SEGMENTS+k] = tb_alloc_payload(cut[k+1] - cut[k]);
      tb_write_bytes(job_seg_addr[job*SEGMENTS+k], cut[k], cut[k+1] - cut[k]);
    end
  endfunction

  // Make one read burst inside the payload fail, past its first beat
  function automatic void tb_fault_payload(input int job);
    int position;
    int k;
    logic [63:0] addr;
    position = $urandom_range(job_len[job] - 1, job_len[job] / 4);
    k = 0;
    while (position >= job_seg_len[job*SEGMENTS+k]) begin
      position -= job_seg_len[job*SEGMENTS+k];
      k++;
    end
    addr = job_seg_addr[job*SEGMENTS+k] + position;
    u_mem.add_error(addr, addr + 1, 0, js_fault_resp, 1);
  endfunction

  // Ring the doorbells held back by tb_hold_doorbell
  task automatic tb_doorbells();
    for (int r = 0; r < n_rings; r++)
      if (ring_active[r]) reg_write(jr_reg(r, JR_TAIL), ring_tail[r] % (1 << ring_size_log2[r]));
  endtask

  // The reason the descriptor check must give, in the specification's order
  function automatic int tb_expected_reason(input int job);
    longint unsigned total;
    bit ended;
    bit bad_order;
    total = 0;
    ended = 0;
    bad_order = 0;
    for (int k = 0; k < SEGMENTS; k++) begin
      if (job_seg_len[job*SEGMENTS+k] == 0) ended = 1;
      else if (ended) bad_order = 1;
      total += job_seg_len[job*SEGMENTS+k];
    end
    if (job_flow[job] >= 32'(FLOWS)) return REASON_FLOW;
    if (job_seg_len[job*SEGMENTS] == 0 || bad_order) return REASON_SEGMENTS;
    if (total > MAX_JOB_BYTES) return REASON_LENGTH;
    if (longint'(job_offset[job]) + total > 64'h1_0000_0000) return REASON_OFFSET;
    if (job_slot[job] >= SLOTS) return REASON_SLOT;
    if (tb_slot_state[job_slot[job]] != SLOT_ACTIVE) return REASON_SLOT;
    if (job_epoch[job] != tb_slot_epoch[job_slot[job]]) return REASON_EPOCH;
    return REASON_NONE;
  endfunction

  function automatic void tb_write_descriptor(input int ring, input int job);
    logic [63:0] addr;
    addr = jring_base(ring) + 64 * (ring_tail[ring] % (1 << ring_size_log2[ring]));
    u_mem.write64(addr, job_cookie[job]);
    u_mem.write32(addr + 8, job_flow[job]);
    u_mem.write8(addr + 12, 8'(job_slot[job]));
    u_mem.write8(addr + 13, 8'(job_epoch[job]));
    u_mem.write8(addr + 14, 8'(job_flags[job]));
    u_mem.write8(addr + 15, 8'($urandom));
    u_mem.write32(addr + 16, job_offset[job]);
    u_mem.write32(addr + 20, 32'(job_capacity[job]));
    u_mem.write64(addr + 24, job_result_addr[job]);
    for (int k = 0; k < n_segments; k++)
      u_mem.write64(addr + 32 + 8 * k, {16'(job_seg_len[job*SEGMENTS+k]),
                                         job_seg_addr[job*SEGMENTS+k][47:0]});
  endfunction

  // Submissions are served by one process, like register accesses
  bit              submit_busy = 0;
  int unsigned     submit_asked = 0;
  int unsigned     submit_done = 0;
  int              submit_ring;
  logic [31:0]     submit_flow;
  int              submit_slot;
  int              submit_epoch;
  int              submit_flags;
  logic [31:0]     submit_offset;
  int              submit_capacity;
  int              submit_job;
  int              submit_seed = 0;

  initial
    forever begin
      int seed_state;
      wait (submit_asked != submit_done);
      if (submit_seed != 0) begin
        seed_state = submit_seed;
        void'($urandom(seed_state));
        submit_seed = 0;
      end
      tb_submit_body(submit_ring, submit_flow, submit_slot, submit_epoch, submit_flags,
                     submit_offset, submit_capacity, submit_job);
      submit_done++;
    end

  // Restart the random draws of the calling test and of the submission process, so that
  // a job set can be repeated for several seeds in one run
  task automatic tb_reseed(input int seed);
    int seed_state;
    seed_state = seed;
    void'($urandom(seed_state));
    submit_seed = seed;
  endtask

  // Submit tb_payload as one job; job returns the table index
  task automatic tb_submit(input int ring, input logic [31:0] flow, input int slot,
                           input int epoch, input int flags, input logic [31:0] offset,
                           input int capacity, output int job);
    while (submit_busy) wait (!submit_busy);
    submit_busy = 1;
    submit_ring = ring;
    submit_flow = flow;
    submit_slot = slot;
    submit_epoch = epoch;
    submit_flags = flags;
    submit_offset = offset;
    submit_capacity = capacity;
    submit_asked++;
    wait (submit_done == submit_asked);
    job = submit_job;
    submit_busy = 0;
  endtask

  task automatic tb_submit_body(input int ring, input logic [31:0] flow, input int slot,
                                input int epoch, input int flags, input logic [31:0] offset,
                                input int capacity, output int job);
    int limit;
    limit = (1 << ring_size_log2[ring]) - 1;
    while (int'(ring_submitted[ring] - ring_completed[ring]) >= limit) @(posedge clk);

    job = int'(tb_job_serial % JOBS);
    if (job_state[job] == JOB_PENDING)
      tb_error($sformatf("job table full: job %0d still pending", job));
    job_cookie[job] = {8'hC5, 8'(ring), 16'(flow), tb_job_serial};
    tb_job_serial++;
    job_ring[job] = ring;
    job_flow[job] = flow;
    job_slot[job] = slot;
    job_epoch[job] = epoch;
    job_flags[job] = flags;
    job_offset[job] = offset;
    job_len[job] = tb_payload_len;
    job_capacity[job] = capacity;
    job_mode[job] = js_mode;
    job_allow[job] = js_allow;
    job_must[job] = js_must;
    job_status[job] = '0;

    // Payload, result buffer and descriptor
    tb_place_segments(job);
    job_result_addr[job] = (js_result_addr != 0) ? js_result_addr : tb_alloc_result(capacity);
    u_mem.fill(job_result_addr[job], 8 * capacity + 32, RESULT_MARK);
    job_reason[job] = tb_expected_reason(job);
    if (js_fault_resp != 2'b00) tb_fault_payload(job);
    tb_write_descriptor(ring, job);
    if (flow < 32'(FLOWS)) begin
      job_prev[job] = flow_last_job[flow] - 1;
      if (job_prev[job] >= 0 && job_ring[job_prev[job]] != ring) job_prev[job] = -1;
      flow_last_job[flow] = job + 1;
    end else begin
      job_prev[job] = -1;
    end

    if (job_mode[job] != EXPECT_NONE) tb_model_expect(job);

    // Doorbell
    job_state[job] = JOB_PENDING;
    job_submit_cycle[job] = tb_cycle;
    tb_jobs_pending++;
    ring_submitted[ring]++;
    ring_tail[ring]++;
    if (!tb_hold_doorbell) reg_write(jr_reg(ring, JR_TAIL), ring_tail[ring] % (1 << ring_size_log2[ring]));
    if (tb_verbose)
      tb_note($sformatf("job %0d ring %0d flow %0d slot %0d offset %0d length %0d reason %0d",
                        job, ring, flow, slot, offset, tb_payload_len, job_reason[job]));
  endtask

  // Check one completion record and its results
  task automatic tb_take_completion(input int ring, input logic [63:0] addr);
    logic [63:0] cookie;
    logic [31:0] flow;
    logic [15:0] status;
    int          job;
    int unsigned limit;
    logic [31:0] previous_end;
    string       name;

    cookie = u_mem.read64(addr);
    flow = u_mem.read32(addr + 8);
    status = {u_mem.read8(addr + 13), u_mem.read8(addr + 12)};
    job = int'(cookie[31:0] % JOBS);
    if (cookie[63:56] != 8'hC5 || job_state[job] != JOB_PENDING || job_cookie[job] != cookie) begin
      tb_error($sformatf("ring %0d record %0d has unknown or repeated cookie 0x%016h", ring,
                         ring_cpl_next[ring], cookie));
      return;
    end
    name = $sformatf("job %0d (ring %0d flow %0d)", job, ring, job_flow[job]);
    job_state[job] = JOB_DONE;
    tb_jobs_pending--;
    tb_jobs_done++;
    ring_completed[ring]++;
    job_status[job] = status;
    job_cpl_addr[job] = addr;
    job_match_count[job] = u_mem.read32(addr + 16);
    job_written[job] = u_mem.read32(addr + 20);
    job_scanned[job] = u_mem.read32(addr + 24);
    job_mismatch[job] = {u_mem.read8(addr + 29), u_mem.read8(addr + 28)};
    job_cpl_reason[job] = u_mem.read8(addr + 30);

    // Record fields
    if (job_ring[job] != ring)
      tb_error($sformatf("%s completed on ring %0d", name, ring));
    if (flow != (job_flow[job] & 32'hF_FFFF))
      tb_error($sformatf("%s record flow_id 0x%08h", name, flow));
    if ({u_mem.read8(addr + 15), u_mem.read8(addr + 14)} != 0 || u_mem.read8(addr + 31) > 1)
      tb_error($sformatf("%s record reserved bits set", name));
    if (job_prev[job] >= 0 && job_state[job_prev[job]] == JOB_PENDING)
      tb_error($sformatf("%s completed before job %0d of its flow", name, job_prev[job]));

    // Descriptor check
    if (job_reason[job] != REASON_NONE) begin
      if (status != 16'h1 || job_cpl_reason[job] != job_reason[job] || job_match_count[job] != 0
          || job_written[job] != 0 || job_scanned[job] != 0)
        tb_error($sformatf("%s: expected MALFORMED reason %0d, got status 0x%04h reason %0d count %0d written %0d scanned %0d",
                           name, job_reason[job], status, job_cpl_reason[job], job_match_count[job],
                           job_written[job], job_scanned[job]));
      if (job_mode[job] != EXPECT_NONE) tb_model_check(job);
      return;
    end
    if (status[ST_MALFORMED] || job_cpl_reason[job] != 0)
      tb_error($sformatf("%s: MALFORMED reason %0d on a valid descriptor", name,
                         job_cpl_reason[job]));
    if ((status & ST_INJECTED & ~job_allow[job]) != 0)
      tb_error($sformatf("%s: status 0x%04h has an error flag the test did not provoke", name, status));
    if ((status & job_must[job]) != job_must[job])
      tb_error($sformatf("%s: status 0x%04h lacks required flags 0x%04h", name, status, job_must[job]));
    if (job_scanned[job] > job_len[job])
      tb_error($sformatf("%s scanned %0d of %0d bytes", name, job_scanned[job], job_len[job]));

    // Written count and MATCH_LIMIT
    limit = job_capacity[job];
    if (tb_match_limit < limit) limit = tb_match_limit;
    if (job_written[job] != ((job_match_count[job] < limit) ? job_match_count[job] : limit))
      tb_error($sformatf("%s: written %0d with match_count %0d, capacity %0d and limit %0d", name,
                         job_written[job], job_match_count[job], job_capacity[job], tb_match_limit));
    if (status[ST_MATCH_LIMIT] != (job_match_count[job] > limit))
      tb_error($sformatf("%s: MATCH_LIMIT %0d with match_count %0d and limit %0d", name,
                         status[ST_MATCH_LIMIT], job_match_count[job], limit));

    // Result records, then the untouched space behind them
    previous_end = 0;
    for (int i = 0; i < int'(job_written[job]) && i < 65536; i++) begin
      logic [63:0] record;
      record = u_mem.read64(job_result_addr[job] + 8 * i);
      tb_result_end[i] = record[31:0];
      tb_result_rule[i] = record[47:32];
      if (record[63:48] != 0)
        tb_error($sformatf("%s result %0d has nonzero bytes 6 and 7", name, i));
      if (i > 0 && record[31:0] < previous_end)
        tb_error($sformatf("%s result %0d end %0d before %0d", name, i, record[31:0], previous_end));
      if (record[31:0] < job_offset[job] || record[31:0] > job_offset[job] + job_len[job] - 1)
        tb_error($sformatf("%s result %0d end %0d outside the job", name, i, record[31:0]));
      previous_end = record[31:0];
    end
    for (int i = 8 * int'(job_written[job]); i < 8 * job_capacity[job] + 32; i++) begin
      if (i > 8 * int'(job_written[job]) + 256 && i < 8 * job_capacity[job]) i = 8 * job_capacity[job];
      if (u_mem.read8(job_result_addr[job] + i) != RESULT_MARK) begin
        tb_error($sformatf("%s wrote result byte %0d past its %0d records", name, i,
                           job_written[job]));
        break;
      end
    end

    if (job_mode[job] != EXPECT_NONE) tb_model_check(job);
  endtask

  // Poll every active completion ring and hand back entries
  task automatic tb_collect_once();
    logic [63:0] addr;
    int size;
    for (int r = 0; r < n_rings; r++) begin
      if (!ring_active[r] || tb_in_reset) continue;
      size = 1 << ring_size_log2[r];
      addr = cring_base(r) + 32 * (ring_cpl_next[r] % size);
      if (u_mem.read8(addr + 31) % 2 == ring_cpl_phase[r]) begin
        tb_take_completion(r, addr);
        ring_cpl_next[r]++;
        if (ring_cpl_next[r] % size == 0) ring_cpl_phase[r] = !ring_cpl_phase[r];
        if (!tb_in_reset) reg_write(cr_reg(r, CR_HEAD), ring_cpl_next[r] % size);
      end
    end
  endtask

  // Collect completions from the first tb_init on, in one process started at the end of the
  // testbench, because Verilator copies a forked process and every task it calls into each caller
  bit              tb_collector_woken = 0;

  task automatic tb_collector();
    wait (tb_collector_woken);
    forever begin
      @(posedge clk);
      tb_collect_once();
    end
  endtask

  // Wake the collector from a forked process all the same. A simulator that seeds each new
  // process from its parent then takes the same draw from the test as before.
  task automatic tb_collector_start();
    if (tb_collector_running) return;
    tb_collector_running = 1;
    fork
      tb_collector_woken = 1;
    join_none
  endtask

  // Wait until every submitted job has completed
  task automatic tb_drain(input int limit, input string what);
    longint unsigned start;
    start = tb_cycle;
    while (tb_jobs_pending > 0 && tb_cycle - start < longint'(limit)) @(posedge clk);
    if (tb_jobs_pending > 0)
      tb_error($sformatf("%s: %0d jobs not complete after %0d cycles", what, tb_jobs_pending, limit));
  endtask

  // Forget every job in flight, after a reset
  task automatic tb_jobs_abandon();
    for (int j = 0; j < JOBS; j++)
      if (job_state[j] == JOB_PENDING) job_state[j] = JOB_ABANDONED;
    tb_jobs_pending = 0;
    tb_model_reset();
    for (int s = 0; s < SLOTS; s++) begin
      tb_slot_state[s] = SLOT_FREE;
      tb_slot_epoch[s] = 0;
    end
  endtask

  task automatic tb_final_checks();
    if (tb_jobs_pending > 0)
      tb_error($sformatf("%0d jobs never completed", tb_jobs_pending));
    tb_model_report();
  endtask

  // Fill tb_payload with random bytes from an alphabet
  function automatic void tb_random_payload(input int len, input string alphabet);
    tb_payload_len = len;
    for (int i = 0; i < len; i++)
      tb_payload[i] = (alphabet.len() == 0) ? 8'($urandom)
                                            : alphabet[$urandom_range(alphabet.len() - 1, 0)];
  endfunction

  function automatic void tb_set_payload(input string text);
    tb_payload_len = text.len();
    for (int i = 0; i < text.len(); i++) tb_payload[i] = text[i];
  endfunction

  function automatic void tb_job_defaults();
    js_segments = 0;
    js_raw = 0;
    js_mode = EXPECT_MODEL;
    js_allow = '0;
    js_must = '0;
    js_fault_resp = 2'b00;
    js_result_addr = '0;
  endfunction
