// Descriptor read errors

  localparam int FETCH_TRAFFIC_RINGS = 4;
  localparam int FETCH_SLVERR_RING = 6;
  localparam int FETCH_DECERR_RING = 11;
  localparam int FETCH_RING_LOG2 = 5;
  localparam int FETCH_IRQ_WAIT = 16;
  localparam int FETCH_HOLD = 3000;
  localparam int FETCH_ISSUE_MARGIN = 100;

  bit          fetch_traffic_run = 0;
  int          fetch_traffic_jobs = 0;
  int          fetch_job_at [RINGS][1 << FETCH_RING_LOG2];
  bit          fetch_flow_started [16];

  // A job of one of the test's flows with signatures and a pair split at random
  task automatic fetch_job(input int ring, input int flow);
    int index;
    tb_random_payload($urandom_range(400, 60), "abcdefghijklmnopqrstuvwxyz ");
    for (int p = 0; p < 2; p++)
      tb_plant(tb_signature($urandom_range(15, 0)), $urandom_range(tb_payload_len - 1, 0));
    tb_plant("alpha--OMEGA", $urandom_range(tb_payload_len - 1, 0));
    index = int'(ring_submitted[ring] % (1 << FETCH_RING_LOG2));
    submit_next(ring, 1200 + flow, 0, !fetch_flow_started[flow], 64);
    fetch_flow_started[flow] = 1;
    fetch_job_at[ring][index] = int'((tb_job_serial - 1) % JOBS);
  endtask

  // Run jobs on the traffic rings until told to stop
  task automatic fetch_traffic();
    fetch_traffic_run = 1;
    fork
      while (fetch_traffic_run) begin
        for (int r = 0; r < FETCH_TRAFFIC_RINGS && fetch_traffic_run; r++) begin
          fetch_job(r, 2 * r + int'(ring_submitted[r] % 2));
          fetch_traffic_jobs++;
          wait_cycles($urandom_range(60, 10));
        end
      end
    join_none
  endtask

  function automatic int fetch_traffic_done();
    int done;
    done = 0;
    for (int r = 0; r < FETCH_TRAFFIC_RINGS; r++) done += int'(ring_completed[r]);
    return done;
  endfunction

  // Wait for an interrupt line to reach a level, with every other line low
  task automatic fetch_irq(input int line, input bit level, input string what);
    int waited;
    waited = 0;
    while (irq[line] !== level && waited < FETCH_IRQ_WAIT) begin
      @(posedge clk);
      waited++;
    end
    if (irq[line] !== level)
      tb_error($sformatf("%s: irq[%0d] is %b after %0d cycles, expected %0d", what, line, irq[line],
                         FETCH_IRQ_WAIT, level));
    if ((irq & ~(8'd1 << line)) !== 8'h00)
      tb_error($sformatf("%s: irq is 0x%02h, only line %0d may be asserted", what, irq, line));
  endtask

  // First descriptor read of a ring accepted since a log position that overlaps a range
  function automatic int fetch_read_entry(input int ring, input int since, input longint unsigned lo,
                                          input longint unsigned hi);
    int e;
    if (u_mem.rlog_count - since > u_mem.LOG_SIZE) since = u_mem.rlog_count - u_mem.LOG_SIZE;
    for (int i = since; i < u_mem.rlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.rlog_addr[e] < hi && u_mem.rlog_addr[e] + 32 * (u_mem.rlog_len[e] + 1) > lo
          && u_mem.rlog_addr[e] >= jring_base(ring) && u_mem.rlog_addr[e] < jring_base(ring) + JRING_STRIDE)
        return e;
    end
    return -1;
  endfunction

  // Last descriptor read of a ring accepted since a log position, or 0
  function automatic longint unsigned fetch_last_read(input int ring, input int since);
    longint unsigned last;
    int e;
    last = 0;
    if (u_mem.rlog_count - since > u_mem.LOG_SIZE) since = u_mem.rlog_count - u_mem.LOG_SIZE;
    for (int i = since; i < u_mem.rlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.rlog_addr[e] >= jring_base(ring) && u_mem.rlog_addr[e] < jring_base(ring) + JRING_STRIDE)
        last = u_mem.rlog_accept[e];
    end
    return last;
  endfunction

  task automatic fetch_check_err(input logic [63:0] addr, input string what);
    reg_check(REG_ERR_STATUS, 32'h1, 32'h3F, {what, ": ERR_STATUS"});
    reg_check(REG_ERR_ADDR_LO, addr[31:0], '1, {what, ": ERR_ADDR_LO"});
    reg_check(REG_ERR_ADDR_HI, addr[63:32], '1, {what, ": ERR_ADDR_HI"});
  endtask

  // A stopped ring: the state of its registers and jobs while traffic runs on other rings
  task automatic fetch_stopped(input int ring, input int head, input longint unsigned stopped_at,
                               input int line, input bit masked, input string what);
    longint unsigned first_read;
    longint unsigned last_beat;
    longint unsigned last_fetch;
    int traffic_before;
    int job;
    int taken;
    int held;

    // Hold the stop while the traffic rings complete jobs
    traffic_before = fetch_traffic_done();
    for (int c = 0; c < FETCH_HOLD; c++) begin
      @(posedge clk);
      if (!masked && irq !== 8'h00) begin
        tb_error($sformatf("%s: irq 0x%02h with the error bit masked and no ring interrupt enabled",
                           what, irq));
        break;
      end
    end
    if (masked) fetch_irq(line, 1, {what, ": error line while stopped"});
    reg_check(jr_reg(ring, JR_ERROR), 32'h1, 32'h1, {what, ": JR_ERROR.STOPPED"});
    reg_check(jr_reg(ring, JR_HEAD), 32'(head), 32'hFFFF, {what, ": JR_HEAD while stopped"});
    tb_note($sformatf("%s: %0d traffic jobs completed in %0d cycles while the ring was stopped", what,
                      fetch_traffic_done() - traffic_before, FETCH_HOLD));
    if (fetch_traffic_done() == traffic_before)
      tb_error($sformatf("%s: no job of the other rings completed while the ring was stopped", what));

    // No fetch after the stop, and nothing from the head on scanned or completed
    last_fetch = fetch_last_read(ring, 0);
    if (last_fetch > stopped_at + FETCH_ISSUE_MARGIN)
      tb_error($sformatf("%s: descriptor read accepted at %0d, %0d cycles after STOPPED was seen", what,
                         last_fetch, last_fetch - stopped_at));
    taken = 0;
    held = 0;
    for (int i = 0; i < int'(ring_submitted[ring]); i++) begin
      job = fetch_job_at[ring][i % (1 << FETCH_RING_LOG2)];
      payload_reads(job, first_read, last_beat);
      if (i < head) begin
        taken++;
        if (job_state[job] != JOB_DONE)
          tb_error($sformatf("%s: descriptor %0d, read before the failed burst, has not completed", what, i));
      end else begin
        held++;
        if (job_state[job] != JOB_PENDING)
          tb_error($sformatf("%s: descriptor %0d at or after JR_HEAD %0d completed while the ring was stopped",
                             what, i, head));
        if (first_read != '1)
          tb_error($sformatf("%s: descriptor %0d at or after JR_HEAD %0d read its payload at %0d while the ring was stopped",
                             what, i, head, first_read));
      end
    end
    tb_note($sformatf("%s: %0d descriptors before JR_HEAD %0d completed, %0d held", what, taken, head, held));
  endtask

  // Resume a stopped ring and wait for its descriptors to complete
  task automatic fetch_resume(input int ring, input int head, input string what);
    int since;
    int e;
    since = u_mem.rlog_count;
    reg_write(jr_reg(ring, JR_ERROR), 32'h1);
    reg_check(jr_reg(ring, JR_ERROR), 32'h0, 32'h1, {what, ": JR_ERROR after the resume"});
    e = -1;
    while (e < 0 && u_mem.rlog_count - since < u_mem.LOG_SIZE) begin
      @(posedge clk);
      e = fetch_read_entry(ring, since, 0, '1);
      if (tb_cycle_limit - tb_cycle < 1000) break;
    end
    if (e < 0) tb_error($sformatf("%s: no descriptor read after the resume", what));
    else if (u_mem.rlog_addr[e] != jring_base(ring) + 64 * head)
      tb_error($sformatf("%s: first descriptor read after the resume at 0x%0h, expected JR_HEAD %0d at 0x%0h",
                         what, u_mem.rlog_addr[e], head, jring_base(ring) + 64 * head));
    while (ring_completed[ring] != ring_submitted[ring] && tb_cycle_limit - tb_cycle > 1000)
      @(posedge clk);
    if (ring_completed[ring] != ring_submitted[ring])
      tb_error($sformatf("%s: %0d of %0d jobs completed after the resume", what, ring_completed[ring],
                         ring_submitted[ring]));
    reg_check(jr_reg(ring, JR_HEAD), ring_submitted[ring] % (1 << FETCH_RING_LOG2), 32'hFFFF,
              {what, ": JR_HEAD after the resume"});
    tb_note($sformatf("%s: every descriptor of the ring completed after the resume", what));
  endtask

  // SLVERR and DECERR on descriptor fetches of two rings while four other rings run
  task automatic test_desc_error();
    ppk_ruleset rs;
    logic [31:0] data;
    logic [63:0] failed_addr;
    logic [63:0] first_failed;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned stopped_at;
    int since;
    int e;
    int head;
    int ring;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(0, FETCH_RING_LOG2);
    for (int r = 0; r < FETCH_TRAFFIC_RINGS; r++) tb_ring_setup(r, FETCH_RING_LOG2, 1);
    tb_ring_setup(FETCH_SLVERR_RING, FETCH_RING_LOG2, 1);
    tb_ring_setup(FETCH_DECERR_RING, FETCH_RING_LOG2, 1);
    for (int f = 0; f < 16; f++) fetch_flow_started[f] = 0;
    rs = tb_signature_set(16, 32'hDE5C_0001);
    tb_rule2(rs, 100, LIT_EXACT, "alpha", LIT_NOCASE, "omega", 0, 40, LINK_AUTO, -1);
    tb_load(0, rs);
    fetch_traffic();

    // SLVERR on the second half of descriptor 6 only, so the burst's other beats are OKAY
    ring = FETCH_SLVERR_RING;
    tb_note($sformatf("ring %0d: three jobs, then eight with SLVERR on one beat of descriptor 6", ring));
    for (int i = 0; i < 3; i++) fetch_job(ring, 8 + i % 2);
    while (ring_completed[ring] != 3) @(posedge clk);
    tb_hold_doorbell = 1;
    for (int i = 0; i < 8; i++) fetch_job(ring, 8 + i % 2);
    lo = jring_base(ring) + 64 * 6 + 32;
    hi = lo + 32;
    u_mem.add_beat_error(lo, hi, 2'b10, 1);
    since = u_mem.rlog_count;
    tb_hold_doorbell = 0;
    tb_doorbells();
    reg_poll(jr_reg(ring, JR_ERROR), 32'h1, 32'h1, 20000, "SLVERR ring stops", data);
    stopped_at = tb_cycle;

    // The failed burst gives the expected head and error address
    e = fetch_read_entry(ring, since, lo, hi);
    if (e < 0) begin
      tb_error("no descriptor read of the SLVERR beat was logged");
      return;
    end
    failed_addr = u_mem.rlog_addr[e];
    head = int'((failed_addr - jring_base(ring)) / 64);
    first_failed = failed_addr;
    tb_note($sformatf("ring %0d: failed burst at descriptor %0d, %0d beats, %0d of them OKAY before the failed beat",
                      ring, head, u_mem.rlog_len[e] + 1, int'(lo - failed_addr) / 32));
    if (failed_addr == lo)
      tb_error("the failed burst started at the failed beat, so no OKAY beat preceded it");
    fetch_check_err(failed_addr, "SLVERR");
    fetch_irq(7, 0, "SLVERR with ERR_MASK clear");

    // A doorbell while stopped is kept for the resume
    for (int i = 0; i < 3; i++) fetch_job(ring, 8 + i % 2);
    fetch_stopped(ring, head, stopped_at, 7, 0, "SLVERR ring");

    // Unmask the error, then resume; the error bit stays until cleared
    reg_write(REG_ERR_MASK, 32'h1);
    fetch_irq(7, 1, "SLVERR unmasked");
    tb_note("resume on a running traffic ring, which must have no effect");
    reg_write(jr_reg(0, JR_ERROR), 32'h1);
    reg_check(jr_reg(0, JR_ERROR), 32'h0, 32'h1, "JR_ERROR of a running ring after a write of 1");
    fetch_resume(ring, head, "SLVERR ring");
    reg_check(REG_ERR_STATUS, 32'h1, 32'h3F, "ERR_STATUS after the resume");
    fetch_irq(7, 1, "error line after the resume");

    // DECERR on every beat of descriptor 1 of a fresh ring, for two fetches, with
    // ERR_STATUS still set, so ERR_ADDR keeps the first failure
    ring = FETCH_DECERR_RING;
    tb_note($sformatf("ring %0d: six jobs with DECERR on descriptor 1 for two fetches, error line 3", ring));
    reg_write(REG_ERR_LINE, 32'h3);
    fetch_irq(3, 1, "error line moved to 3");
    tb_hold_doorbell = 1;
    for (int i = 0; i < 6; i++) fetch_job(ring, 10 + i % 2);
    lo = jring_base(ring) + 64;
    hi = lo + 64;
    u_mem.add_error(lo, hi, 0, 2'b11, 2);
    since = u_mem.rlog_count;
    tb_hold_doorbell = 0;
    tb_doorbells();
    reg_poll(jr_reg(ring, JR_ERROR), 32'h1, 32'h1, 20000, "DECERR ring stops", data);
    stopped_at = tb_cycle;
    e = fetch_read_entry(ring, since, lo, hi);
    if (e < 0) begin
      tb_error("no descriptor read of the DECERR range was logged");
      return;
    end
    failed_addr = u_mem.rlog_addr[e];
    head = int'((failed_addr - jring_base(ring)) / 64);
    tb_note($sformatf("ring %0d: failed burst at descriptor %0d, %0d beats", ring, head,
                      u_mem.rlog_len[e] + 1));
    fetch_check_err(first_failed, "DECERR while ERR_STATUS was set");
    fetch_stopped(ring, head, stopped_at, 3, 1, "DECERR ring");

    // Clear the error, resume into the second failure, then resume at once
    reg_write(REG_ERR_STATUS, 32'h1);
    fetch_irq(3, 0, "error line after ERR_STATUS was cleared");
    since = u_mem.rlog_count;
    reg_write(jr_reg(ring, JR_ERROR), 32'h1);
    reg_poll(REG_ERR_STATUS, 32'h1, 32'h1, 20000, "DECERR again after the first resume", data);
    reg_poll(jr_reg(ring, JR_ERROR), 32'h1, 32'h1, 20000, "DECERR ring stops again", data);
    e = fetch_read_entry(ring, since, lo, hi);
    if (e < 0 || u_mem.rlog_addr[e] != failed_addr)
      tb_error($sformatf("the refetch after the resume did not start at JR_HEAD %0d", head));
    fetch_resume(ring, head, "DECERR ring");
    fetch_check_err(failed_addr, "DECERR after the second failure");
    fetch_irq(3, 1, "error line after the second failure");
    reg_write(REG_ERR_STATUS, 32'h1);
    fetch_irq(3, 0, "error line after the last clear");

    // Let the traffic end and check that every job completed once
    fetch_traffic_run = 0;
    tb_drain(200000, "traffic after the descriptor errors");
    tb_wait_idle(20000, "idle after the descriptor errors");
    reg_check(REG_ERR_STATUS, 32'h0, 32'h3F, "ERR_STATUS at the end");
    for (int r = 0; r < RINGS; r++)
      if (ring_active[r]) reg_check(jr_reg(r, JR_ERROR), 32'h0, 32'h1, $sformatf("JR_ERROR[%0d] at the end", r));
    tb_note($sformatf("%0d traffic jobs, %0d descriptor read bursts with an error", fetch_traffic_jobs,
                      u_mem.rd_err_bursts));
    if (u_mem.rd_err_bursts < 3)
      tb_error($sformatf("only %0d of the 3 injected descriptor errors were read", u_mem.rd_err_bursts));
  endtask
