// Job tag release

  localparam int RELEASE_RING = 15;
  localparam int RELEASE_STREAM_RINGS = 8;
  localparam int RELEASE_STREAM_JOBS = 20;
  localparam int RELEASE_HELD_BYTES = 4096;
  localparam int RELEASE_WAIT = 16;
  localparam int RELEASE_READ_CLIENTS = 4;
  localparam int RELEASE_LEAD = 64;
  localparam int RELEASE_WINDOW = 2048;

  // Write log entry of a job's completion record, or -1
  function automatic int release_record_entry(input int job);
    int oldest;
    int e;
    oldest = (u_mem.wlog_count > u_mem.LOG_SIZE) ? u_mem.wlog_count - u_mem.LOG_SIZE : 0;
    for (int i = u_mem.wlog_count - 1; i >= oldest; i--) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.wlog_addr[e] == job_cpl_addr[job] && u_mem.wlog_accept[e] >= job_submit_cycle[job])
        return e;
    end
    return -1;
  endfunction

  function automatic bit release_is_record(input int entry);
    return u_mem.wlog_addr[entry] >= CRING_AREA
           && u_mem.wlog_addr[entry] < CRING_AREA + CRING_STRIDE * RINGS;
  endfunction

  // Cycle the read of a job's last payload byte was accepted, or 0
  function automatic longint unsigned release_last_read(input int job);
    longint unsigned last_byte;
    int oldest;
    int e;
    last_byte = 0;
    for (int k = 0; k < n_segments; k++)
      if (job_seg_len[job*SEGMENTS+k] > 0)
        last_byte = job_seg_addr[job*SEGMENTS+k] + job_seg_len[job*SEGMENTS+k] - 1;
    oldest = (u_mem.rlog_count > u_mem.LOG_SIZE) ? u_mem.rlog_count - u_mem.LOG_SIZE : 0;
    for (int i = u_mem.rlog_count - 1; i >= oldest; i--) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.rlog_addr[e] <= last_byte && u_mem.rlog_addr[e] + 32 * (u_mem.rlog_len[e] + 1) > last_byte
          && u_mem.rlog_accept[e] >= job_submit_cycle[job])
        return u_mem.rlog_accept[e];
    end
    return 0;
  endfunction

  // A job of the held flow with one planted signature near its end
  task automatic release_job(input int flow, input bit start, input int length, output int job);
    tb_random_payload(length, "abcdefgh");
    tb_plant(tb_signature(flow % 8), length - 24);
    submit_next(RELEASE_RING, flow, 0, start, 16);
    job = int'((tb_job_serial - 1) % JOBS);
  endtask

  // Cycles from the held job's record to the first payload read of the next job
  task automatic release_gap(input int held, input int next, input string what,
                             output longint unsigned record_cycle, output int tag,
                             output longint signed gap);
    longint unsigned first_read;
    longint unsigned last_beat;
    int entry;
    entry = release_record_entry(held);
    payload_reads(next, first_read, last_beat);
    record_cycle = 0;
    tag = -1;
    gap = -1;
    if (entry < 0 || first_read == '1) begin
      tb_error($sformatf("%s: no record write for job %0d or no payload read for job %0d", what,
                         held, next));
      return;
    end
    record_cycle = u_mem.wlog_accept[entry];
    tag = int'(u_mem.wlog_id[entry][CLIENT_TAG_W-1:0]);
    if (u_mem.wlog_id[entry][5:CLIENT_TAG_W] != 2'(WR_RESULT))
      tb_error($sformatf("%s: record of job %0d written with ID 0x%02h, not the result writer's",
                         what, held, u_mem.wlog_id[entry]));
    gap = longint'(first_read) - longint'(record_cycle);
    if (gap <= 0)
      tb_error($sformatf("%s: job %0d read its payload at %0d, before the record of job %0d at %0d",
                         what, next, first_read, held, record_cycle));
  endtask

  // Submit malformed jobs one at a time behind a closed write channel until the given
  // number have no record taken. PERF[10] counts a malformed job once its record is taken,
  // and a tag is released then, so the first job's tag is reused by the second, whose
  // record waits behind the first one's and holds up every later malformed record. Each
  // job picked after that holds the lowest tag that was free.
  task automatic release_hold_tags(input int wanted, input int first_flow);
    logic [31:0] first_count;
    logic [31:0] counted;
    int submitted;
    submitted = 0;
    tb_perf(PERF_MALFORMED, first_count);
    counted = first_count;
    while (submitted - int'(counted - first_count) < wanted && submitted < 4 * JOB_TAGS) begin
      submit_malformed(submitted % RELEASE_STREAM_RINGS, 32'(first_flow + submitted), 0, 0, 0,
                       32'h0, 0, 0, 0, 0);
      submitted++;
      wait_cycles(64);
      tb_perf(PERF_MALFORMED, counted);
    end
    if (submitted - int'(counted - first_count) != wanted)
      tb_error($sformatf("%0d malformed jobs behind a closed write channel, %0d without a record taken, expected %0d",
                         submitted, submitted - int'(counted - first_count), wanted));
  endtask

  // Wait until every streaming ring has fetched up to a full window
  task automatic release_wait_windows(input int beyond_window, input string what);
    logic [31:0] data;
    int head;
    for (int r = 0; r < RELEASE_STREAM_RINGS; r++) begin
      head = int'(ring_submitted[r]) - beyond_window;
      reg_poll(jr_reg(r, JR_HEAD), 32'hFFFF, 32'(head % (1 << ring_size_log2[r])), 20000,
               $sformatf("%s, ring %0d", what, r), data);
    end
    reg_poll(jr_reg(RELEASE_RING, JR_HEAD), 32'hFFFF,
             ring_submitted[RELEASE_RING] % (1 << ring_size_log2[RELEASE_RING]), 20000,
             $sformatf("%s, ring %0d", what, RELEASE_RING), data);
  endtask

  // A lane job with the highest tag ends while malformed records of lower tags are taken as
  // fast as the engine takes them. The job's save is reported after its record, so its tag
  // can fall due in the same cycle as a malformed one.
  task automatic test_malformed_stream();
    ppk_ruleset rs;
    bit recorded [RELEASE_WINDOW];
    longint unsigned record_cycle;
    longint unsigned last_read;
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned open_at;
    longint signed idle_gap;
    longint signed idle_end;
    longint signed gap;
    longint signed bound;
    int window;
    int longest;
    int run;
    int stream_first;
    int held;
    int next;
    int tag;
    int lower;
    int higher;
    int offset;
    int e;
    tb_cycle_limit = 600000;
    tb_memory_fixed(4);
    tb_init(0, 6);
    for (int r = 0; r < RELEASE_STREAM_RINGS; r++) tb_ring_setup(r, 6, 1);
    tb_ring_setup(RELEASE_RING, 6, 1);
    rs = tb_signature_set(8, 32'hD229_0001);
    tb_load(0, rs);

    // Fill a lane's bank with the slot so that the held jobs do not wait for it
    release_job(61, 1, 256, held);
    tb_drain(50000, "bank fill job");

    // Measure the idle path from the held job's record to the next job of its flow
    tb_note("idle engine: a long job and the next job of its flow queued behind it");
    release_job(60, 1, RELEASE_HELD_BYTES, held);
    release_job(60, 0, 64, next);
    tb_drain(50000, "idle path jobs");
    tb_wait_idle(20000, "idle after the idle path jobs");
    release_gap(held, next, "idle path", record_cycle, tag, idle_gap);
    idle_end = longint'(record_cycle) - longint'(release_last_read(held));
    tb_note($sformatf("idle path: record of tag %0d %0d cycles after the last payload read, next job's payload read %0d cycles after the record",
                      tag, idle_end, idle_gap));
    if (idle_gap <= 0) return;

    // Hold every tag but the last behind a closed write channel
    tb_note($sformatf("%0d malformed jobs hold tags behind a closed write channel", JOB_TAGS - 1));
    u_mem.aw_ready_pct = 0;
    release_hold_tags(JOB_TAGS - 1, 120);

    // Give the held job the last tag
    tb_note($sformatf("held job on ring %0d takes the last tag", RELEASE_RING));
    release_job(50, 1, RELEASE_HELD_BYTES, held);
    do begin
      @(posedge clk);
      payload_reads(held, first_read, last_beat);
    end while (first_read == '1 && tb_cycle - job_submit_cycle[held] < 20000);

    // Queue the next job of the held flow and fill every streaming window
    tb_note($sformatf("next job of the held flow and %0d malformed jobs on %0d rings queued",
                      RELEASE_STREAM_JOBS * RELEASE_STREAM_RINGS, RELEASE_STREAM_RINGS));
    tb_hold_doorbell = 1;
    release_job(50, 0, 64, next);
    for (int i = 0; i < RELEASE_STREAM_JOBS; i++)
      for (int r = 0; r < RELEASE_STREAM_RINGS; r++)
        submit_malformed(r, 32'(200 + RELEASE_STREAM_RINGS * i + r), 0, 0, 0, 32'h0, 0, 0, 0, 0);
    tb_hold_doorbell = 0;
    tb_doorbells();
    release_wait_windows(RELEASE_STREAM_JOBS - 8, "streaming windows full");

    // Open the write channel shortly before the held job ends
    do begin
      @(posedge clk);
      last_read = release_last_read(held);
    end while (last_read == 0 && tb_cycle - job_submit_cycle[held] < 20000);
    open_at = last_read + longint'(idle_end) - RELEASE_LEAD;
    if (tb_cycle >= open_at)
      tb_error($sformatf("the streaming windows filled at %0d, after the write channel was due to open at %0d",
                         tb_cycle, open_at));
    while (tb_cycle < open_at) @(posedge clk);
    tb_note("write channel open, malformed stream running");
    stream_first = u_mem.wlog_count;
    u_mem.aw_ready_pct = 100;
    tb_drain(100000, "malformed stream");
    tb_wait_idle(20000, "idle after the malformed stream");
    release_gap(held, next, "malformed stream", record_cycle, tag, gap);
    if (gap <= 0) return;

    // Mark the cycles after the held record in which a lower tag's record was issued
    for (int c = 0; c < RELEASE_WINDOW; c++) recorded[c] = 0;
    higher = 0;
    for (int i = stream_first; i < u_mem.wlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (!release_is_record(e) || u_mem.wlog_accept[e] <= record_cycle) continue;
      offset = int'(u_mem.wlog_accept[e] - record_cycle);
      if (int'(u_mem.wlog_id[e][CLIENT_TAG_W-1:0]) < tag) begin
        if (offset < RELEASE_WINDOW) recorded[offset] = 1;
      end else if (longint'(offset) < gap) begin
        higher++;
      end
    end

    // Allow the release wait, one grant to every streaming ring before the held ring's
    // pick and one to every other read client before the payload read
    bound = idle_gap + RELEASE_WAIT + RELEASE_STREAM_RINGS + RELEASE_READ_CLIENTS - 1;

    // Count the lower tags' records while the held flow waited, and the longest gap
    window = (gap < bound - idle_gap) ? int'(gap) : int'(bound - idle_gap);
    lower = 0;
    longest = 0;
    run = 0;
    for (int c = 1; c <= window; c++)
      if (recorded[c]) begin
        lower++;
        run = 0;
      end else begin
        run++;
        if (run > longest) longest = run;
      end

    tb_note($sformatf("held job: tag %0d, record %0d cycles after the write channel opened",
                      tag, longint'(record_cycle) - longint'(open_at)));
    tb_note($sformatf("%0d records of lower tags in the %0d cycles after the held record, longest gap %0d cycles, %0d records of higher tags",
                      lower, window, longest, higher));
    tb_note($sformatf("next job of the held flow read its payload %0d cycles after the record, %0d on the idle engine, bound %0d",
                      gap, idle_gap, bound));
    if (tag != JOB_TAGS - 1)
      tb_error($sformatf("the held job has tag %0d, not the highest (%0d)", tag, JOB_TAGS - 1));
    if (longest > 1 || higher > 0)
      tb_error("the malformed stream did not run at full rate on lower tags while the held flow waited");
    if (gap > bound)
      tb_error($sformatf("held flow released late: next job's payload read %0d cycles after the record, bound %0d",
                         gap, bound));
  endtask
