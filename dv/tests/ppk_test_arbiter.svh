// Weighted round-robin of the ring fetch and the dispatcher

  // Rings of the job ring reads since a read log entry, in order
  function automatic string fetch_order(input int first);
    string text;
    text = "";
    for (int i = first; i < u_mem.rlog_count; i++)
      if (u_mem.rlog_addr[i] >= JRING_AREA && u_mem.rlog_addr[i] < JRING_AREA + JRING_STRIDE * RINGS)
        text = $sformatf("%s%s%0d", text, (text == "") ? "" : " ", (u_mem.rlog_addr[i] - JRING_AREA) / JRING_STRIDE);
    return text;
  endfunction

  // Ring fetch order with the descriptor read data held back
  task automatic test_wrr_fetch_order();
    ppk_ruleset rs;
    int weights [3];
    string text;
    string expected;
    int first_log;
    int job;
    longint unsigned start;
    tb_cycle_limit = 200000;
    tb_memory_fixed(8);
    tb_init(0, 6);
    weights = '{3, 3, 1};
    for (int r = 0; r < 3; r++) tb_ring_setup(r, 6, weights[r]);
    rs = tb_signature_set(8, 32'h3F0E_0001);
    tb_load(0, rs);

    tb_note("eight descriptors on each of rings 0 to 2, weights 3, 3 and 1, written under CTRL.STOP");
    reg_write(REG_CTRL, 32'h1);
    u_mem.hold_reads(JRING_AREA, JRING_AREA + JRING_STRIDE * RINGS, 256, 0, 0);
    tb_hold_doorbell = 1;
    for (int r = 0; r < 3; r++)
      for (int i = 0; i < 8; i++) begin
        tb_random_payload(40, "abcdefgh");
        tb_plant(tb_signature(i), 10);
        tb_submit(r, 32'(3100 + 8 * r + i), 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
      end
    tb_hold_doorbell = 0;
    tb_doorbells();
    wait_cycles(50);

    tb_note("CTRL.STOP cleared, descriptor read data held");
    first_log = u_mem.rlog_count;
    reg_write(REG_CTRL, 32'h0);
    start = tb_cycle;
    text = "";
    while (text.len() < 11 && tb_cycle - start < 2000) begin
      @(posedge clk);
      text = fetch_order(first_log);
    end
    wait_cycles(100);
    text = fetch_order(first_log);
    expected = "0 0 1 1 2 2";
    tb_note($sformatf("descriptor bursts in ring order %s", text));
    if (text != expected)
      tb_error($sformatf("descriptor bursts in ring order %s, expected %s", text, expected));

    u_mem.release_reads();
    tb_drain(100000, "jobs of the three rings");
  endtask

  // Completions of each ring in order, noted by a process of their own
  int  share_sequence [$];
  bit  share_watch = 0;

  task automatic share_monitor();
    int seen [2];
    seen = '{int'(ring_completed[0]), int'(ring_completed[1])};
    while (share_watch) begin
      @(posedge clk);
      for (int r = 0; r < 2; r++)
        while (seen[r] < int'(ring_completed[r])) begin
          share_sequence.push_back(r);
          seen[r]++;
        end
    end
  endtask

  // Job lengths of a phase
  int  share_low = 30;
  int  share_high = 40;

  // One phase of dispatch with two rings of 16 flows each, one job at a time per flow
  task automatic share_phase(input int weight0, input int weight1, input int base_flow);
    int flow_job [32];
    logic [31:0] flow_offset [32];
    int submitted;
    int measure = 180;
    int limit = 260;
    int counted [2];
    int run;
    int longest;
    real share;
    real target;
    bit any_done;
    reg_write(jr_reg(0, JR_CTRL), 32'd1 | (32'(weight0) << 8));
    reg_write(jr_reg(1, JR_CTRL), 32'd1 | (32'(weight1) << 8));
    tb_note($sformatf("weights %0d and %0d, 16 flows on each ring", weight0, weight1));

    share_sequence.delete();
    share_watch = 1;
    fork
      share_monitor();
    join_none
    tb_hold_doorbell = 1;
    for (int k = 0; k < 32; k++) begin
      tb_random_payload($urandom_range(share_high, share_low), "abcdefgh");
      tb_submit(k / 16, 32'(base_flow + k), 0, tb_slot_epoch[0], 1, 32'd0, 16, flow_job[k]);
      flow_offset[k] = 32'(tb_payload_len);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    submitted = 32;

    // Submit each flow's next job once its last one has completed
    while (share_sequence.size() < measure) begin
      @(posedge clk);
      for (int k = 0; k < 32 && submitted < limit; k++)
        if (job_state[flow_job[k]] == JOB_DONE) begin
          tb_random_payload($urandom_range(share_high, share_low), "abcdefgh");
          tb_submit(k / 16, 32'(base_flow + k), 0, tb_slot_epoch[0], 0, flow_offset[k], 16, flow_job[k]);
          flow_offset[k] += 32'(tb_payload_len);
          submitted++;
        end
    end
    tb_drain(200000, "jobs of both rings");
    share_watch = 0;
    wait_cycles(2);

    // Share of each ring and the longest run of one ring over the measured completions
    counted = '{0, 0};
    run = 0;
    longest = 0;
    for (int i = 0; i < measure; i++) begin
      counted[share_sequence[i]]++;
      run = (i > 0 && share_sequence[i] == share_sequence[i-1]) ? run + 1 : 1;
      if (run > longest) longest = run;
    end
    share = real'(counted[1]) / real'(measure);
    target = real'(weight1) / real'(weight0 + weight1);
    tb_note($sformatf("weights %0d and %0d: ring 0 completed %0d and ring 1 %0d of the first %0d, ring 1 share %.3f (target %.3f), longest run %0d",
                      weight0, weight1, counted[0], counted[1], measure, share, target, longest));
    if (share < target - 0.1 || share > target + 0.1)
      tb_error($sformatf("weights %0d and %0d: ring 1 share %.3f, expected %.3f within 0.1", weight0, weight1, share,
                         target));
    if (longest > 16)
      tb_error($sformatf("weights %0d and %0d: %0d completions of one ring in a row while both had work",
                         weight0, weight1, longest));
  endtask

  // Dispatch shares of two rings that always have eligible jobs
  task automatic test_wrr_dispatch_share();
    ppk_ruleset rs;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 6);
    if (LANES > 1) begin
      share_low = 400;
      share_high = 480;
    end
    rs = tb_signature_set(8, 32'h5A4E_0001);
    tb_load(0, rs);
    share_phase(2, 1, 3200);
    share_phase(1, 3, 3300);
  endtask
