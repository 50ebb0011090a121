// Reset and descriptor check tests

  // Move registers away from their reset values
  task automatic disturb_registers();
    reg_write(REG_MATCH_LIMIT, 32'd77);
    reg_write(REG_CYCLE_BUDGET, 32'd5000);
    reg_write(REG_RUN_AHEAD, 32'd512);
    reg_write(REG_ERR_MASK, 32'h3F);
    reg_write(REG_ERR_LINE, 32'h2);
    reg_write(REG_CRING_IRQ_MASK, 32'hFFFF);
    for (int s = 0; s < n_slots; s++) begin
      reg_write(sl_reg(s, SL_IMAGE_LO), 32'h1000_0000 + 32'(s) * 32'h100);
      reg_write(sl_reg(s, SL_IMAGE_LEN), 32'h2000);
      reg_write(sl_reg(s, SL_LIT_REGION), 32'h0010_0000 | 32'(s));
    end
  endtask

  // Reset with no traffic, then check registers and run again
  task automatic test_reset_alone();
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(2, 4);
    run_smoke_jobs("before reset", 0);
    disturb_registers();
    reg_write(REG_CTRL, 32'h1);

    tb_note("reset with the memory model, no traffic");
    tb_reset(12, 1);
    check_reset_values("after reset alone");

    tb_note("engine usable after reset");
    tb_init(2, 4);
    run_smoke_jobs("after reset", 0);
  endtask

  // One descriptor with raw segments and no payload
  task automatic submit_malformed(input int ring, input logic [31:0] flow, input int slot,
                                  input int epoch, input int flags, input logic [31:0] offset,
                                  input int len0, input int len1, input int len2, input int len3);
    int job;
    int lengths [SEGMENTS];
    tb_job_defaults();
    lengths = '{len0, len1, len2, len3};
    js_raw = 1;
    for (int k = 0; k < SEGMENTS; k++) begin
      js_seg_len[k] = lengths[k];
      js_seg_addr[k] = PAYLOAD_AREA + 64'h80_0000 + 64'h2_0000 * k + $urandom_range(255, 0);
    end
    tb_payload_len = 0;
    tb_submit(ring, flow, slot, epoch, flags, offset, 4, job);
    tb_job_defaults();
  endtask

  // Every descriptor check reason, and their order
  task automatic test_malformed();
    logic [31:0] data;
    int count;
    int burst = 20;
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(2, 3);

    tb_note("one reason at a time");
    submit_malformed(0, 32'h10_0000, 0, 0, 0, 32'h0, 100, 0, 0, 0);
    submit_malformed(0, 32'h1, 0, 0, 0, 32'h0, 0, 10, 0, 0);
    submit_malformed(0, 32'h1, 0, 0, 0, 32'h0, 10, 0, 10, 0);
    submit_malformed(1, 32'h2, 0, 0, 0, 32'h0, 65535, 2, 0, 0);
    submit_malformed(1, 32'h3, 0, 0, 0, 32'hFFFF_FFF0, 17, 0, 0, 0);
    submit_malformed(0, 32'h4, 9, 0, 0, 32'h0, 17, 0, 0, 0);
    submit_malformed(0, 32'h4, 3, 0, 0, 32'h0, 17, 0, 0, 0);

    tb_note("boundaries that pass the earlier checks");
    submit_malformed(1, 32'h5, 2, 0, 0, 32'h0, 65535, 1, 0, 0);
    submit_malformed(1, 32'h5, 2, 0, 0, 32'hFFFF_FFF0, 16, 0, 0, 0);
    submit_malformed(1, 32'hF_FFFF, 2, 0, 0, 32'h0, 1, 0, 0, 0);

    tb_note("several reasons at once");
    submit_malformed(0, 32'h8000_0000, 9, 0, 0, 32'hFFFF_FFFF, 0, 65535, 65535, 0);
    submit_malformed(0, 32'h6, 9, 0, 0, 32'hFFFF_FFFF, 0, 65535, 65535, 0);
    submit_malformed(0, 32'h6, 9, 0, 0, 32'hFFFF_FFFF, 65535, 65535, 0, 0);
    submit_malformed(1, 32'h6, 9, 0, 0, 32'hFFFF_FFFF, 100, 0, 0, 0);

    tb_note("a burst of malformed jobs on one flow");
    for (int i = 0; i < burst; i++)
      submit_malformed(i % 2, 32'h7, $urandom_range(15, 0), 0, 0, 32'(i * 100), 0, 0, 0, 0);

    tb_drain(100000, "malformed jobs");
    count = 14 + 20;
    tb_perf(PERF_MALFORMED, data);
    if (data != 32'(count)) tb_error($sformatf("PERF[10] is %0d after %0d malformed jobs", data, count));
  endtask

  bit traffic_stop = 0;
  bit traffic_running = 0;

  // Submit jobs over a set of flows until told to stop
  task automatic background_traffic(input int flows, input int first_flow, input int slot);
    traffic_running = 1;
    traffic_stop = 0;
    fork
      begin
        int flow;
        while (!traffic_stop) begin
          flow = $urandom_range(flows - 1, 0);
          tb_random_payload($urandom_range(3000, 64), "abcdefghij ");
          tb_plant(tb_signature($urandom_range(15, 0)), $urandom_range(tb_payload_len, 0));
          submit_next(flow % 4, first_flow + flow, slot,
                      flow_next[(first_flow + flow) % 1024] == 0, 16);
        end
        traffic_running = 0;
      end
    join_none
  endtask

  task automatic stop_traffic();
    traffic_stop = 1;
    while (traffic_running) @(posedge clk);
  endtask

  // Reset in mid-traffic with the memory model reset alongside
  task automatic test_reset_traffic();
    ppk_ruleset rs;
    int rounds = 3;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    for (int round = 0; round < rounds; round++) begin
      tb_init(4, 5);
      rs = tb_signature_set(16, 32'h5E70_0000 + 32'(round));
      tb_load(0, rs);
      for (int f = 0; f < 1024; f++) flow_next[f] = 0;
      background_traffic(16, 1100, 0);
      wait_cycles($urandom_range(12000, 2000));
      stop_traffic();
      tb_note($sformatf("round %0d: reset with %0d jobs in flight, %0d reads and %0d writes outstanding",
                        round, tb_jobs_pending, u_mem.rd_pending, u_mem.wr_pending));
      tb_reset($urandom_range(20, 2), 1);
      reg_check(REG_STATUS, 32'h1, 32'h7, "STATUS after reset in traffic");
      reg_check(sl_reg(0, SL_STATE), 32'h0, 32'hFF03, "SL_STATE after reset in traffic");
      reg_check(jr_reg(0, JR_HEAD), 32'h0, 32'hFFFF, "JR_HEAD after reset in traffic");
    end

    tb_note("reset during a LOAD");
    tb_init(4, 5);
    rs = tb_signature_set(16, 32'h5E70_0100);
    tb_load_regions(0, rs, 5, 512, 7, 2048, LOAD_OK, 0);
    wait_cycles($urandom_range(60, 5));
    tb_reset(4, 1);

    tb_note("final round runs to completion, old contexts ignored");
    tb_init(4, 5);
    tb_load(0, rs);
    for (int i = 0; i < 40; i++) begin
      tb_random_payload($urandom_range(2000, 64), "abcdefghij ");
      tb_plant(tb_signature($urandom_range(15, 0)), $urandom_range(tb_payload_len, 0));
      submit_next(i % 4, 1100 + i % 16, 0, 0, 16);
    end
    tb_drain(2000000, "jobs after the resets");
  endtask

  // STOP under traffic, IDLE, then resume
  task automatic test_stop_idle();
    ppk_ruleset rs;
    logic [31:0] data;
    logic [31:0] head [4];
    int done_at_idle;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    tb_init(4, 6);
    rs = tb_signature_set(16, 32'h5709_0001);
    tb_load(0, rs);

    for (int round = 0; round < 2; round++) begin
      tb_note($sformatf("round %0d: STOP under traffic", round));
      tb_hold_doorbell = 1;
      for (int i = 0; i < 120; i++) begin
        tb_random_payload($urandom_range(2500, 64), "abcdefghij ");
        tb_plant(tb_signature($urandom_range(15, 0)), $urandom_range(tb_payload_len, 0));
        submit_next(i % 4, 1200 + i % 24, 0, round == 0 && i < 24, 16);
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      wait_cycles($urandom_range(6000, 1000));
      reg_write(REG_CTRL, 32'h1);
      tb_wait_idle(2000000, "IDLE after STOP");
      wait_cycles(200);
      done_at_idle = tb_jobs_done;
      for (int r = 0; r < 4; r++) reg_read(jr_reg(r, JR_HEAD), head[r]);
      for (int r = 0; r < 4; r++) begin
        int unsigned consumed;
        consumed = ring_completed[r] % (1 << ring_size_log2[r]);
        if (head[r] % (1 << ring_size_log2[r]) != consumed)
          tb_error($sformatf("ring %0d at IDLE: JR_HEAD %0d but %0d jobs completed", r, head[r],
                             ring_completed[r]));
      end
      wait_cycles(1000);
      if (tb_jobs_done != done_at_idle) tb_error("a job completed while stopped and idle");
      for (int r = 0; r < 4; r++)
        reg_check(jr_reg(r, JR_HEAD), head[r], 32'hFFFF, $sformatf("JR_HEAD[%0d] frozen by STOP", r));
      tb_note($sformatf("%0d of %0d jobs done at IDLE, clearing STOP", done_at_idle, tb_job_serial));
      reg_write(REG_CTRL, 32'h0);
      tb_drain(3000000, "jobs after STOP cleared");
    end
  endtask
