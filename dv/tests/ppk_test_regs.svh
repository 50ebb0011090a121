// Register tests

  // Check every register against its reset value
  task automatic check_reset_values(input string when);
    reg_check(REG_ID, ENGINE_ID, '1, {when, " ID"});
    reg_check(REG_CTRL, 32'h0, 32'h1, {when, " CTRL"});
    reg_check(REG_STATUS, 32'h1, 32'h7, {when, " STATUS"});
    reg_check(REG_GENERATION, 32'h0, '1, {when, " GENERATION"});
    reg_check(REG_CTX_BASE_LO, 32'h0, '1, {when, " CTX_BASE_LO"});
    reg_check(REG_CTX_BASE_HI, 32'h0, '1, {when, " CTX_BASE_HI"});
    reg_check(REG_MATCH_LIMIT, 32'hFFFF_FFFF, '1, {when, " MATCH_LIMIT"});
    reg_check(REG_CYCLE_BUDGET, 32'h0, '1, {when, " CYCLE_BUDGET"});
    reg_check(REG_RUN_AHEAD, 32'd1536, '1, {when, " RUN_AHEAD"});
    reg_check(REG_CTX_CMD, 32'h0, '1, {when, " CTX_CMD"});
    reg_check(REG_CRING_IRQ_STATUS, 32'h0, 32'hFFFF, {when, " CRING_IRQ_STATUS"});
    reg_check(REG_CRING_IRQ_MASK, 32'h0, 32'hFFFF, {when, " CRING_IRQ_MASK"});
    reg_check(REG_ERR_STATUS, 32'h0, 32'h3F, {when, " ERR_STATUS"});
    reg_check(REG_ERR_MASK, 32'h0, 32'h3F, {when, " ERR_MASK"});
    reg_check(REG_ERR_LINE, 32'h7, 32'h7, {when, " ERR_LINE"});
    reg_check(REG_ERR_ADDR_LO, 32'h0, '1, {when, " ERR_ADDR_LO"});
    reg_check(REG_ERR_ADDR_HI, 32'h0, '1, {when, " ERR_ADDR_HI"});
    for (int n = 0; n < n_perf; n++)
      reg_check(perf_reg(n), 32'h0, '1, $sformatf("%s PERF[%0d]", when, n));
    for (int r = 0; r < n_rings; r++) begin
      reg_check(jr_reg(r, JR_BASE_LO), 32'h0, '1, $sformatf("%s JR_BASE_LO[%0d]", when, r));
      reg_check(jr_reg(r, JR_BASE_HI), 32'h0, '1, $sformatf("%s JR_BASE_HI[%0d]", when, r));
      reg_check(jr_reg(r, JR_SIZE), 32'h0, 32'h1F, $sformatf("%s JR_SIZE[%0d]", when, r));
      reg_check(jr_reg(r, JR_TAIL), 32'h0, 32'hFFFF, $sformatf("%s JR_TAIL[%0d]", when, r));
      reg_check(jr_reg(r, JR_HEAD), 32'h0, 32'hFFFF, $sformatf("%s JR_HEAD[%0d]", when, r));
      reg_check(jr_reg(r, JR_CTRL), 32'h100, 32'hFF01, $sformatf("%s JR_CTRL[%0d]", when, r));
      reg_check(jr_reg(r, JR_ERROR), 32'h0, 32'h1, $sformatf("%s JR_ERROR[%0d]", when, r));
      reg_check(cr_reg(r, CR_BASE_LO), 32'h0, '1, $sformatf("%s CR_BASE_LO[%0d]", when, r));
      reg_check(cr_reg(r, CR_BASE_HI), 32'h0, '1, $sformatf("%s CR_BASE_HI[%0d]", when, r));
      reg_check(cr_reg(r, CR_SIZE), 32'h0, 32'h1F, $sformatf("%s CR_SIZE[%0d]", when, r));
      reg_check(cr_reg(r, CR_HEAD), 32'h0, 32'hFFFF, $sformatf("%s CR_HEAD[%0d]", when, r));
      reg_check(cr_reg(r, CR_TAIL), 32'h1_0000, 32'h1_FFFF, $sformatf("%s CR_TAIL[%0d]", when, r));
      reg_check(cr_reg(r, CR_CTRL), 32'h0, 32'hFFFF_FF07, $sformatf("%s CR_CTRL[%0d]", when, r));
    end
    for (int s = 0; s < n_slots; s++) begin
      reg_check(sl_reg(s, SL_STATE), 32'h0, 32'hFF03, $sformatf("%s SL_STATE[%0d]", when, s));
      reg_check(sl_reg(s, SL_COUNT), 32'h0, '1, $sformatf("%s SL_COUNT[%0d]", when, s));
      reg_check(sl_reg(s, SL_IMAGE_LO), 32'h0, '1, $sformatf("%s SL_IMAGE_LO[%0d]", when, s));
      reg_check(sl_reg(s, SL_IMAGE_HI), 32'h0, '1, $sformatf("%s SL_IMAGE_HI[%0d]", when, s));
      reg_check(sl_reg(s, SL_IMAGE_LEN), 32'h0, '1, $sformatf("%s SL_IMAGE_LEN[%0d]", when, s));
      reg_check(sl_reg(s, SL_LIT_REGION), 32'h0, '1, $sformatf("%s SL_LIT_REGION[%0d]", when, s));
      reg_check(sl_reg(s, SL_RULE_REGION), 32'h0, '1, $sformatf("%s SL_RULE_REGION[%0d]", when, s));
      reg_check(sl_reg(s, SL_CMD), 32'h0, '1, $sformatf("%s SL_CMD[%0d]", when, s));
      reg_check(sl_reg(s, SL_ERROR), 32'h0, 32'hF, $sformatf("%s SL_ERROR[%0d]", when, s));
    end
    check_unmapped(when);
  endtask

  task automatic check_unmapped(input string when);
    logic [15:0] unmapped [12];
    unmapped = '{16'h0044, 16'h007C, 16'h00B0, 16'h0FFC, 16'h101C, 16'h13FC, 16'h1400,
                 16'h2018, 16'h2400, 16'h3024, 16'h3200, 16'hFFFC};
    foreach (unmapped[i])
      reg_check(unmapped[i], 32'h0, '1, $sformatf("%s unmapped 0x%04h", when, unmapped[i]));
  endtask

  task automatic test_reg_reset();
    tb_cycle_limit = 100000;
    tb_note("reading reset values");
    check_reset_values("after reset");
  endtask

  // Write and read back every writable field, and check read-only and unmapped writes
  task automatic test_reg_access();
    logic [31:0] value;
    logic [31:0] data;
    tb_cycle_limit = 200000;

    tb_note("global registers");
    value = $urandom();
    reg_write(REG_CTX_BASE_LO, value);
    reg_check(REG_CTX_BASE_LO, value & 32'hFFFF_FC00, '1, "CTX_BASE_LO");
    value = $urandom();
    reg_write(REG_CTX_BASE_HI, value);
    reg_check(REG_CTX_BASE_HI, value, '1, "CTX_BASE_HI");
    value = $urandom();
    reg_write(REG_MATCH_LIMIT, value);
    reg_check(REG_MATCH_LIMIT, value, '1, "MATCH_LIMIT");
    reg_write(REG_MATCH_LIMIT, 32'hFFFF_FFFF);
    value = $urandom();
    reg_write_strobe(REG_CYCLE_BUDGET, value, 4'b0001);
    reg_check(REG_CYCLE_BUDGET, value, '1, "CYCLE_BUDGET written with wstrb 0001");
    reg_write(REG_CYCLE_BUDGET, 32'h0);
    reg_write(REG_RUN_AHEAD, 32'd1280);
    reg_check(REG_RUN_AHEAD, 32'd1280, '1, "RUN_AHEAD");
    reg_write(REG_RUN_AHEAD, 32'd1536);
    reg_write(REG_CTRL, 32'h1);
    reg_check(REG_CTRL, 32'h1, 32'h1, "CTRL.STOP");
    reg_write(REG_CTRL, 32'h0);
    reg_check(REG_CTRL, 32'h0, 32'h1, "CTRL.STOP cleared");
    value = $urandom();
    reg_write(REG_CRING_IRQ_MASK, value);
    reg_check(REG_CRING_IRQ_MASK, value, 32'hFFFF, "CRING_IRQ_MASK");
    reg_write(REG_CRING_IRQ_MASK, 32'h0);
    value = $urandom();
    reg_write(REG_ERR_MASK, value);
    reg_check(REG_ERR_MASK, value, 32'h3F, "ERR_MASK");
    reg_write(REG_ERR_MASK, 32'h0);
    reg_write(REG_ERR_LINE, 32'h3);
    reg_check(REG_ERR_LINE, 32'h3, 32'h7, "ERR_LINE");
    reg_write(REG_ERR_LINE, 32'h7);

    tb_note("read-only, write-one-to-clear and unmapped writes");
    reg_write(REG_ID, 32'h0);
    reg_check(REG_ID, ENGINE_ID, '1, "ID after a write");
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
    reg_check(REG_STATUS, 32'h1, 32'h7, "STATUS after a write");
    reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    reg_check(REG_ERR_STATUS, 32'h0, 32'h3F, "ERR_STATUS after a write of ones");
    reg_write(REG_ERR_ADDR_LO, 32'hFFFF_FFFF);
    reg_check(REG_ERR_ADDR_LO, 32'h0, '1, "ERR_ADDR_LO after a write");
    reg_write(REG_CRING_IRQ_STATUS, 32'hFFFF);
    reg_check(REG_CRING_IRQ_STATUS, 32'h0, 32'hFFFF, "CRING_IRQ_STATUS after a write of ones");
    reg_write(16'h0044, 32'hFFFF_FFFF);
    reg_write(16'h4000, 32'hFFFF_FFFF);
    check_unmapped("after unmapped writes");

    tb_note("job and completion rings");
    for (int r = 0; r < n_rings; r++) begin
      value = $urandom();
      reg_write(jr_reg(r, JR_BASE_LO), value);
      reg_check(jr_reg(r, JR_BASE_LO), value & 32'hFFFF_FFC0, '1, $sformatf("JR_BASE_LO[%0d]", r));
      value = $urandom();
      reg_write(jr_reg(r, JR_BASE_HI), value);
      reg_check(jr_reg(r, JR_BASE_HI), value, '1, $sformatf("JR_BASE_HI[%0d]", r));
      value = $urandom_range(16, 1);
      reg_write(jr_reg(r, JR_SIZE), value);
      reg_check(jr_reg(r, JR_SIZE), value, 32'h1F, $sformatf("JR_SIZE[%0d]", r));
      reg_write(jr_reg(r, JR_CTRL), 32'h0000_5A00);
      reg_check(jr_reg(r, JR_CTRL), 32'h0000_5A00, 32'hFF01, $sformatf("JR_CTRL[%0d]", r));
      reg_write(jr_reg(r, JR_TAIL), 32'h1);
      reg_check(jr_reg(r, JR_TAIL), 32'h1, 32'hFFFF, $sformatf("JR_TAIL[%0d]", r));
      reg_write(jr_reg(r, JR_HEAD), 32'h7);
      reg_check(jr_reg(r, JR_HEAD), 32'h0, 32'hFFFF, $sformatf("JR_HEAD[%0d] after a write", r));
      reg_write(jr_reg(r, JR_SIZE), 32'h4);
      reg_check(jr_reg(r, JR_TAIL), 32'h0, 32'hFFFF, $sformatf("JR_TAIL[%0d] after JR_SIZE", r));
      reg_write(jr_reg(r, JR_ERROR), 32'h1);
      reg_check(jr_reg(r, JR_ERROR), 32'h0, 32'h1, $sformatf("JR_ERROR[%0d]", r));
      reg_write(jr_reg(r, JR_CTRL), 32'h0000_0100);

      value = $urandom();
      reg_write(cr_reg(r, CR_BASE_LO), value);
      reg_check(cr_reg(r, CR_BASE_LO), value & 32'hFFFF_FFE0, '1, $sformatf("CR_BASE_LO[%0d]", r));
      value = $urandom();
      reg_write(cr_reg(r, CR_BASE_HI), value);
      reg_check(cr_reg(r, CR_BASE_HI), value, '1, $sformatf("CR_BASE_HI[%0d]", r));
      reg_write(cr_reg(r, CR_SIZE), 32'h5);
      reg_check(cr_reg(r, CR_SIZE), 32'h5, 32'h1F, $sformatf("CR_SIZE[%0d]", r));
      reg_check(cr_reg(r, CR_TAIL), 32'h1_0000, 32'h1_FFFF, $sformatf("CR_TAIL[%0d] after CR_SIZE", r));
      // A head may not pass the tail, so the doorbell is written with the tail's value
      reg_write(cr_reg(r, CR_HEAD), 32'h0);
      reg_check(cr_reg(r, CR_HEAD), 32'h0, 32'hFFFF, $sformatf("CR_HEAD[%0d]", r));
      reg_write(cr_reg(r, CR_TAIL), 32'h9);
      reg_check(cr_reg(r, CR_TAIL), 32'h1_0000, 32'h1_FFFF, $sformatf("CR_TAIL[%0d] after a write", r));
      value = $urandom();
      reg_write(cr_reg(r, CR_CTRL), value);
      reg_check(cr_reg(r, CR_CTRL), value, 32'hFFFF_FF07, $sformatf("CR_CTRL[%0d]", r));
      reg_write(cr_reg(r, CR_SIZE), 32'h5);
      reg_check(cr_reg(r, CR_HEAD), 32'h0, 32'hFFFF, $sformatf("CR_HEAD[%0d] after CR_SIZE", r));
      reg_write(cr_reg(r, CR_CTRL), 32'h0);
    end

    tb_note("slots");
    for (int s = 0; s < n_slots; s++) begin
      value = $urandom();
      reg_write(sl_reg(s, SL_IMAGE_LO), value);
      reg_check(sl_reg(s, SL_IMAGE_LO), value & 32'hFFFF_FFE0, '1, $sformatf("SL_IMAGE_LO[%0d]", s));
      value = $urandom();
      reg_write(sl_reg(s, SL_IMAGE_HI), value);
      reg_check(sl_reg(s, SL_IMAGE_HI), value, '1, $sformatf("SL_IMAGE_HI[%0d]", s));
      value = $urandom() & 32'hFFFF_FFE0;
      reg_write(sl_reg(s, SL_IMAGE_LEN), value);
      reg_check(sl_reg(s, SL_IMAGE_LEN), value, '1, $sformatf("SL_IMAGE_LEN[%0d]", s));
      value = $urandom();
      reg_write(sl_reg(s, SL_LIT_REGION), value);
      reg_check(sl_reg(s, SL_LIT_REGION), value, '1, $sformatf("SL_LIT_REGION[%0d]", s));
      value = $urandom();
      reg_write(sl_reg(s, SL_RULE_REGION), value);
      reg_check(sl_reg(s, SL_RULE_REGION), value, '1, $sformatf("SL_RULE_REGION[%0d]", s));
      reg_write(sl_reg(s, SL_STATE), 32'hFFFF_FFFF);
      reg_check(sl_reg(s, SL_STATE), 32'h0, 32'hFF03, $sformatf("SL_STATE[%0d] after a write", s));
      reg_write(sl_reg(s, SL_COUNT), 32'hFFFF_FFFF);
      reg_check(sl_reg(s, SL_COUNT), 32'h0, '1, $sformatf("SL_COUNT[%0d] after a write", s));
      reg_write(sl_reg(s, SL_CMD), 32'h0);
      reg_check(sl_reg(s, SL_CMD), 32'h0, '1, $sformatf("SL_CMD[%0d]", s));
      // RETIRE of a FREE slot is refused with BUSY
      reg_write(sl_reg(s, SL_CMD), 32'h2);
      reg_check(sl_reg(s, SL_ERROR), LOAD_BUSY, 32'hF, $sformatf("SL_ERROR[%0d] after RETIRE of a FREE slot", s));
      reg_check(sl_reg(s, SL_STATE), 32'h0, 32'h3, $sformatf("SL_STATE[%0d] after refused RETIRE", s));
    end

    tb_note("generation, performance counters and context command");
    value = $urandom() | 32'h1;
    reg_write(REG_CTX_BASE_LO, CTX_AREA[31:0]);
    reg_write(REG_CTX_BASE_HI, CTX_AREA[63:32]);
    reg_write(REG_GENERATION, value);
    reg_check(REG_GENERATION, value, '1, "GENERATION");
    reg_check(REG_STATUS, 32'h2, 32'h2, "STATUS.ENABLED after GENERATION");
    wait_cycles(200);
    reg_read(perf_reg(PERF_CYCLES), data);
    if (data < 200) tb_error($sformatf("PERF[0] is %0d after 200 enabled cycles", data));
    reg_write(perf_reg(PERF_CYCLES), 32'h1234);
    reg_read(perf_reg(PERF_CYCLES), data);
    if (data > 100) tb_error($sformatf("PERF[0] is %0d just after a clearing write", data));
    reg_write(REG_CTX_CMD, 32'h1);
    reg_check(REG_CTX_CMD, 32'h0, '1, "CTX_CMD reads as zero");
    reg_poll(REG_STATUS, 32'h4, 32'h0, 5000, "STATUS.CTX_BUSY after FLUSH", data);
  endtask

  // Accesses presented in the first cycle after reset ends
  task automatic test_reset_first_cycle();
    logic [31:0] data;
    logic [31:0] value;
    longint unsigned release_cycle;
    int rounds = 4;
    tb_cycle_limit = 100000;

    for (int round = 0; round < rounds; round++) begin
      tb_note($sformatf("round %0d: reset, then %s in the first cycle", round,
                        (round % 2) ? "a write" : "a read"));
      tb_in_reset = 1;
      @(negedge clk);
      rst_n = 1'b0;
      mem_rst_n = 1'b0;
      repeat (3 + round) @(posedge clk);
      value = $urandom();
      release_cycle = tb_cycle;
      rst_n <= 1'b1;
      mem_rst_n <= 1'b1;
      tb_in_reset = 0;
      if (round % 2 == 0) begin
        reg_read(REG_ID, data);
        if (data != ENGINE_ID)
          tb_error($sformatf("first-cycle read of ID gave 0x%08h", data));
      end else begin
        fork
          reg_write(REG_CTX_BASE_HI, value);
          reg_read(REG_MATCH_LIMIT, data);
        join
        if (data != 32'hFFFF_FFFF)
          tb_error($sformatf("first-cycle read of MATCH_LIMIT gave 0x%08h", data));
        reg_check(REG_CTX_BASE_HI, value, '1, "CTX_BASE_HI written in the first cycle");
      end
      tb_note($sformatf("access done %0d cycles after release", tb_cycle - release_cycle));
    end
    tb_ring_forget();
    tb_jobs_abandon();
  endtask
