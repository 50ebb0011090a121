// Completion flag and ring tests

  // Tracker entries beyond 25 at a context save, then the later jobs of the flow
  task automatic test_overflow_loss();
    ppk_ruleset rs;
    ppk_rule rule;
    logic [31:0] data;
    logic [127:0] header;
    logic [31:0] loss_at;
    int flow = 2100;
    int rules = 40;
    int job;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'hC0F1_0001);
    for (int r = 0; r < rules; r++) begin
      rule = new(r);
      rule.add(tb_spread_literal(2 * r, 0));
      rule.add(tb_spread_literal(2 * r + 1, 3000));
      rs.add(rule);
    end
    tb_load(0, rs);

    tb_note($sformatf("a job that leaves %0d rules waiting for their second literal", rules));
    tb_random_payload(1200, "abcdefgh");
    for (int r = 0; r < rules; r++) tb_plant_spread(2 * r, 200 + 9 * r);
    js_must = 16'd1 << ST_OVERFLOW;
    submit_next(0, flow, 0, 1, 16);
    job = int'((tb_job_serial - 1) % JOBS);
    loss_at = flow_next[flow % 1024] - 1;
    tb_job_defaults();
    tb_drain(200000, "the job that overflows at its save");

    // Read the saved header back
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
    header = {u_mem.read64(tb_ctx_base + 1024 * flow + 8), u_mem.read64(tb_ctx_base + 1024 * flow)};
    tb_note($sformatf("job %0d status 0x%04h, context holds %0d entries, loss_valid %0d at %0d",
                      job, job_status[job], header[31:24], header[1], header[127:96]));
    if (header[0] != 1'b1 || header[31:24] != 8'd25)
      tb_error($sformatf("context of flow %0d: valid %0d with %0d entries, expected 25", flow, header[0],
                         header[31:24]));
    if (header[1] != 1'b1 || header[127:96] != loss_at)
      tb_error($sformatf("context of flow %0d: loss_valid %0d loss_offset %0d, expected 1 and %0d", flow,
                         header[1], header[127:96], loss_at));

    tb_note("the next job completes the saved rules and carries STATE_LOSS");
    tb_random_payload(800, "abcdefgh");
    for (int r = 0; r < rules; r++) tb_plant_spread(2 * r + 1, 100 + 9 * r);
    js_must = 16'd1 << ST_STATE_LOSS;
    submit_next(0, flow, 0, 0, 64);
    job = int'((tb_job_serial - 1) % JOBS);
    tb_job_defaults();
    tb_drain(200000, "the job after the overflow");
    tb_note($sformatf("job %0d status 0x%04h with %0d matches", job, job_status[job],
                      job_match_count[job]));
    if (job_match_count[job] != 32'(header[31:24]))
      tb_error($sformatf("job %0d found %0d matches from %0d saved entries", job, job_match_count[job],
                         header[31:24]));

    tb_note("a job with FLOW_START ends the loss");
    tb_random_payload(400, "abcdefgh");
    submit_next(1, flow, 0, 1, 16);
    job = int'((tb_job_serial - 1) % JOBS);
    tb_drain(100000, "the restarted flow");
    if (job_status[job][ST_STATE_LOSS] || job_status[job][ST_OVERFLOW])
      tb_error($sformatf("job %0d after FLOW_START has status 0x%04h", job, job_status[job]));
  endtask

  // First write burst since a log position that overlaps a range, as start and end
  task automatic first_burst(input int since, input logic [63:0] low, input logic [63:0] high,
                             output logic [63:0] start, output logic [63:0] finish);
    int e;
    start = '1;
    finish = '1;
    for (int i = since; i < u_mem.wlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.wlog_addr[e] < high && u_mem.wlog_addr[e] + 32 * (u_mem.wlog_len[e] + 1) > low) begin
        start = u_mem.wlog_addr[e];
        finish = start + 32 * (u_mem.wlog_len[e] + 1);
        return;
      end
    end
  endtask

  // Check ERR_STATUS and ERR_ADDR against the first burst into a failed range, then clear
  task automatic result_error_check(input int since, input logic [63:0] low, input logic [63:0] high,
                                    input string what);
    logic [31:0] status;
    logic [31:0] address_low;
    logic [31:0] address_high;
    logic [63:0] address;
    logic [63:0] start;
    logic [63:0] finish;
    reg_poll(REG_ERR_STATUS, 32'h4, 32'h4, 20000, {what, ": ERR_STATUS bit 2"}, status);
    reg_read(REG_ERR_ADDR_LO, address_low);
    reg_read(REG_ERR_ADDR_HI, address_high);
    address = {address_high, address_low};
    first_burst(since, low, high, start, finish);
    tb_note($sformatf("%s: ERR_STATUS 0x%02h, ERR_ADDR 0x%016h, failed burst 0x%016h to 0x%016h", what,
                      status, address, start, finish));
    if (status[5:0] != 6'h4)
      tb_error($sformatf("%s: ERR_STATUS 0x%02h, expected only the result write error", what, status));
    if (address < start || address >= finish)
      tb_error($sformatf("%s: ERR_ADDR 0x%016h lies outside the failed burst at 0x%016h", what, address,
                         start));
    reg_write(REG_ERR_STATUS, 32'h3F);
    reg_check(REG_ERR_STATUS, 32'h0, 32'h3F, "ERR_STATUS cleared");
  endtask

  // Result writes answered with SLVERR, before and after the completion record
  task automatic test_result_error();
    ppk_ruleset rs;
    logic [63:0] low;
    int failed;
    int since;
    int marks = 150;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    u_mem.keep_failed_writes = 1;
    tb_init(2, 5);
    rs = tb_signature_set(8, 32'hC0F2_0001);
    tb_load(0, rs);

    tb_note("jobs of other flows on both rings before the failing one");
    for (int i = 0; i < 4; i++) begin
      tb_random_payload(600, "abcdefgh ");
      tb_plant(tb_signature(i), 100 + 50 * i);
      submit_next(i % 2, 2200 + i, 0, 1, 16);
    end

    // Fail the first result burst while later results are still to come, with write
    // responses fast enough to return before the completion record is issued
    tb_note($sformatf("a job of %0d matches whose first result write returns SLVERR", marks));
    u_mem.set_latency(4, 60, 2, 4);
    since = u_mem.wlog_count;
    tb_hold_doorbell = 1;
    tb_random_payload(100 * marks + 100, "abcdefgh ");
    for (int m = 0; m < marks; m++) tb_plant(tb_signature(m % 8), 100 * m + 40);
    js_allow = 16'd1 << ST_RESULT_ERROR;
    js_must = 16'd1 << ST_RESULT_ERROR;
    submit_next(0, 2210, 0, 1, 256);
    failed = int'((tb_job_serial - 1) % JOBS);
    tb_job_defaults();
    low = job_result_addr[failed];
    u_mem.add_error(low, low + 8, 1, 2'b10, -1);
    tb_random_payload(3000, "abcdefgh ");
    tb_plant(tb_signature(5), 1000);
    submit_next(1, 2204, 0, 1, 16);
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(400000, "the failing job beside another");
    u_mem.clear_errors();
    tb_note($sformatf("job %0d status 0x%04h, %0d of %0d results written", failed, job_status[failed],
                      job_written[failed], job_match_count[failed]));
    if (job_written[failed] != 32'(marks))
      tb_error($sformatf("job %0d wrote %0d results of %0d", failed, job_written[failed], marks));
    result_error_check(since, low, low + 8, "first result write failed");

    tb_note("later jobs of the same flows are clean");
    for (int i = 0; i < 4; i++) begin
      tb_random_payload(500, "abcdefgh ");
      tb_plant(tb_signature(i + 4), 200);
      submit_next(i % 2, 2200 + i, 0, 0, 16);
    end
    tb_random_payload(500, "abcdefgh ");
    tb_plant(tb_signature(7), 300);
    submit_next(0, 2210, 0, 0, 16);
    tb_drain(200000, "jobs after the failed one");

    // Fail only the last result write and hold its response long after the record is out
    tb_note("a job whose last result write fails after its completion record is issued");
    u_mem.set_latency(4, 60, 400, 400);
    since = u_mem.wlog_count;
    tb_hold_doorbell = 1;
    tb_random_payload(2000, "abcdefgh ");
    for (int m = 0; m < 40; m++) tb_plant(tb_signature(m % 8), 40 * m + 20);
    submit_next(1, 2211, 0, 1, 64);
    failed = int'((tb_job_serial - 1) % JOBS);
    low = job_result_addr[failed] + 8 * 39;
    u_mem.add_error(low, low + 8, 1, 2'b10, -1);
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(400000, "the job with a late result error");
    tb_note($sformatf("job %0d status 0x%04h", failed, job_status[failed]));
    if (job_status[failed][ST_RESULT_ERROR])
      tb_error($sformatf("job %0d has RESULT_ERROR from a response after its record", failed));
    result_error_check(since, low, low + 8, "last result write failed");
    u_mem.clear_errors();
    tb_memory_stress();
    u_mem.keep_failed_writes = 0;
  endtask

  // A completion ring of four entries that software leaves full, then drains
  task automatic test_cpl_ring_full();
    ppk_ruleset rs;
    logic [31:0] data;
    int jobs = 10;
    int ring_log2 = 2;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(1, 5);
    rs = tb_signature_set(16, 32'hC0F3_0001);
    tb_load(0, rs);

    // Take ring 0 from the collector and shrink its completion ring below its job ring
    ring_active[0] = 0;
    reg_write(cr_reg(0, CR_SIZE), 32'(ring_log2));
    reg_check(cr_reg(0, CR_TAIL), 32'h1_0000, 32'h1_FFFF, "CR_TAIL after CR_SIZE");

    tb_note($sformatf("%0d jobs on a job ring of 32 entries and a completion ring of 4", jobs));
    for (int i = 0; i < jobs; i++) begin
      tb_random_payload(300, "abcdefgh ");
      tb_plant(tb_signature(i), 100);
      submit_next(0, 2300 + i % 4, 0, i < 4, 16);
    end

    // Hold CR_HEAD at 0 and check the engine stops with one entry free
    reg_poll(cr_reg(0, CR_TAIL), 32'hFFFF, 32'd3, 100000, "CR_TAIL reaches 3", data);
    wait_cycles(3000);
    reg_check(cr_reg(0, CR_TAIL), 32'h1_0003, 32'h1_FFFF, "CR_TAIL of the full ring");
    if (u_mem.read8(cring_base(0) + 32 * 3 + 31) != 8'h00 || u_mem.read64(cring_base(0) + 32 * 3) != 64'h0)
      tb_error("the entry below CR_HEAD was written while the ring was full");
    tb_note($sformatf("ring full: CR_TAIL 3 with CR_HEAD 0, %0d jobs pending", tb_jobs_pending));

    tb_note("release the ring to the collector and drain");
    ring_size_log2[0] = ring_log2;
    ring_active[0] = 1;
    tb_drain(200000, "jobs behind the full ring");
    reg_check(cr_reg(0, CR_TAIL), 32'h1_0000 | 32'(jobs % 4), 32'h1_FFFF, "CR_TAIL after the drain");
    tb_wait_idle(20000, "idle after the drain");
  endtask
