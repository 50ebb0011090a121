// Flow state: context misses, bank refills and restart points

  // Payload from text in which '~' stands for a zero byte
  function automatic void tb_set_zpayload(input string text);
    tb_payload_len = text.len();
    for (int i = 0; i < text.len(); i++) tb_payload[i] = (text[i] == "~") ? 8'h00 : text[i];
  endfunction

  function automatic ppk_component tb_zcomp(input ppk_lit_kind_e kind, input string text,
                                            input int gap_min, input int gap_max);
    ppk_component comp;
    ppk_bytes bytes;
    bytes = new();
    for (int i = 0; i < text.len(); i++) bytes.push((text[i] == "~") ? 8'h00 : text[i]);
    comp = new(kind, "", gap_min, gap_max);
    comp.bytes = bytes;
    return comp;
  endfunction

  // A miss with every cache entry dirty behind failing write-backs, or pinned by a job
  task automatic test_ctx_no_victim();
    ppk_ruleset rs;
    logic [31:0] data;
    longint unsigned submitted;
    int job;
    int waiting [4];
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 7);
    rs = tb_signature_set(16, 32'hC7E0_0001);
    tb_rule2(rs, 100, LIT_EXACT, "left", LIT_EXACT, "right", 0, 400, LINK_AUTO, -1);
    tb_load(0, rs);

    tb_note("every context write-back fails from now on");
    u_mem.add_error(tb_ctx_base, tb_ctx_base + 1024 * FLOWS, 1, 2'b10, -1);
    tb_note($sformatf("%0d flows fill the cache with dirty contexts", CTX_CACHE_ENTRIES - LANES));
    for (int f = 0; f < CTX_CACHE_ENTRIES - LANES; f++) begin
      tb_random_payload($urandom_range(200, 40), "abcdefgh");
      tb_plant("left", tb_payload_len - 4);
      submit_next(f % 2, 1100 + f, 0, 1, 16);
    end
    tb_drain(400000, "jobs that fill the cache");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h4, 32'h0, 50000, "FLUSH done", data);
    reg_check(REG_ERR_STATUS, 32'h1 << ERR_CTX_WRITE, 32'h1 << ERR_CTX_WRITE,
              "ERR_STATUS context write error after FLUSH");

    tb_note("long jobs of new flows pin the last free entries");
    for (int f = 0; f < LANES; f++) begin
      tb_random_payload(6000, "abcdefgh");
      submit_next(f % 2, 1200 + f, 0, 1, 16);
    end
    wait_cycles(1500);

    tb_note("jobs of more new flows miss with no entry to take");
    for (int f = 0; f < 4; f++) begin
      tb_random_payload(300, "abcdefgh");
      tb_plant(tb_signature(f), 100);
      tb_plant("left", 150);
      tb_plant("right", 200);
      js_mode = EXPECT_DEFER;
      js_allow = 16'd1 << ST_CTX_ERROR;
      js_must = 16'd1 << ST_CTX_ERROR;
      submit_next(f % 2, 1300 + f, 0, 1, 16);
      waiting[f] = int'((tb_job_serial - 1) % JOBS);
      tb_job_defaults();
    end
    tb_drain(400000, "jobs that found no victim");

    tb_note("with every entry dirty and failing, a miss completes at once");
    for (int f = 0; f < 4; f++) begin
      tb_random_payload(64, "abcdefgh");
      tb_plant(tb_signature(f + 4), 20);
      js_mode = EXPECT_DEFER;
      js_allow = 16'd1 << ST_CTX_ERROR;
      js_must = 16'd1 << ST_CTX_ERROR;
      submitted = tb_cycle;
      submit_next(0, 1400 + f, 0, 1, 16);
      job = int'((tb_job_serial - 1) % JOBS);
      tb_job_defaults();
      tb_drain(20000, "lone job with no victim");
      if (job_state[job] == JOB_DONE)
        tb_note($sformatf("flow %0d: completed %0d cycles after submission", 1400 + f,
                          record_write(job) - submitted));
    end

    tb_note("write-backs succeed again: the cached flows continue");
    u_mem.clear_errors();
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h4, 32'h0, 100000, "FLUSH done", data);
    reg_write(REG_ERR_STATUS, 32'h3F);
    for (int f = 0; f < CTX_CACHE_ENTRIES - LANES; f += 6) begin
      tb_random_payload(100, "abcdefgh");
      tb_plant("right", 10);
      submit_next(f % 2, 1100 + f, 0, 0, 16);
    end
    for (int f = 0; f < 4; f++) begin
      tb_random_payload(100, "abcdefgh");
      tb_plant("right", 30);
      submit_next(f % 2, 1300 + f, 0, 0, 16);
    end
    tb_drain(400000, "jobs after the write-backs");
  endtask

  // An approximate ruleset for a slot, its patterns set by the variant
  function automatic ppk_ruleset refill_set(input int variant);
    ppk_ruleset rs;
    string words [4];
    words = '{"abcde", "fghij", "klmno", "pqrst"};
    rs = new(32'hAF10_0000 + 32'(variant));
    tb_rule1(rs, 10 + variant, LIT_APPROX, words[variant % 4]);
    tb_rule1(rs, 20 + variant, LIT_APPROX, {words[(variant + 1) % 4], "xy"});
    tb_rule2(rs, 30 + variant, LIT_EXACT, "key", LIT_APPROX, words[(variant + 2) % 4], 0, 4, LINK_AUTO, -1);
    return rs;
  endfunction

  // Text that hits every slot's approximate literals at distance zero and one
  function automatic void refill_payload(input int len);
    string texts [6];
    texts = '{"abxde", "fghj", "klmnno", "pqrstxy", "keyabcde", "fgXijxy"};
    tb_random_payload(len, "abcdefghijklmnopqrstuvwxyz");
    for (int p = 0; p < 4; p++) begin
      string text;
      text = texts[$urandom_range(5, 0)];
      tb_plant(text, $urandom_range(len - text.len() - 16, 0));
    end
    tb_plant(texts[$urandom_range(5, 0)], len - 8);
  endfunction

  // Approximate hits at the end of a job, then at once a job of a slot just loaded
  task automatic test_approx_refill();
    ppk_ruleset sets [6];
    int slot_old;
    int slot_new;
    int job;
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(4, 6);
    for (int v = 0; v < 6; v++) sets[v] = refill_set(v);
    tb_load(0, sets[0]);
    tb_load(1, sets[1]);

    tb_note("warm every lane's two banks with slots 0 and 1");
    for (int i = 0; i < 16; i++) begin
      refill_payload(200);
      submit_next(i % 4, 1500 + i % 8, i % 2, i < 8, 64);
    end
    tb_drain(400000, "warm-up jobs");

    // Each round loads a new slot, then each lane alternates jobs of the old slot that
    // end on approximate hits with jobs of the new one
    for (int round = 0; round < 4; round++) begin
      slot_old = round % 2;
      slot_new = 2 + round % 2;
      if (round >= 2) begin
        tb_retire(slot_new);
        tb_wait_slot(slot_new, SLOT_FREE, 50000, "slot free for its reload");
      end
      tb_note($sformatf("round %0d: LOAD slot %0d, then jobs of slots %0d and %0d in turn", round,
                        slot_new, slot_old, slot_new));
      tb_load(slot_new, sets[2 + round]);
      tb_hold_doorbell = 1;
      for (int i = 0; i < 16; i++) begin
        if (i % 2 == 0) begin
          refill_payload($urandom_range(300, 60));
          submit_next(i % 4, 1520 + 8 * round + i / 2, slot_old, 1, 64);
        end else begin
          refill_payload($urandom_range(120, 40));
          tb_submit(i % 4, 32'(1600 + 8 * round + i / 2), slot_new, tb_slot_epoch[slot_new], 3, 32'd0, 64, job);
        end
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(400000, "refill round");
    end
  endtask

  // Bytes before a restart point never take part in a match
  task automatic test_restart_prefix();
    ppk_ruleset rs;
    ppk_rule rule;
    int flow;
    int job;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(2, 5);

    rs = new(32'h2E57_0001);
    rule = new(1);
    rule.add(tb_zcomp(LIT_EXACT, "~ab", 0, 0));
    rs.add(rule);
    rule = new(2);
    rule.add(tb_zcomp(LIT_EXACT, "~~~~", 0, 0));
    rs.add(rule);
    rule = new(3);
    rule.add(tb_zcomp(LIT_EXACT, "~a", 0, 0));
    rs.add(rule);
    rule = new(4);
    rule.add(tb_zcomp(LIT_APPROX, "~~abc", 0, 0));
    rs.add(rule);
    rule = new(5);
    rule.add(tb_zcomp(LIT_EXACT, "~", 0, 0));
    rs.add(rule);
    tb_rule2(rs, 6, LIT_EXACT, "PRE", LIT_EXACT, "POST", 0, 10, LINK_AUTO, -1);
    tb_rule2(rs, 7, LIT_EXACT, "PRE", LIT_EXACT, "POST", 0, 600, LINK_INTERVAL, -1);
    tb_rule1(rs, 8, LIT_EXACT, "SPLITLIT");
    tb_load(0, rs);

    tb_note("flow starts at offsets 0 and 1000 on bytes that need the bytes before them");
    flow = 1700;
    for (int at = 0; at < 2; at++) begin
      tb_set_zpayload("abc ab~ab ~~ab ~abc~~~~a");
      tb_submit(at, 32'(flow), 0, tb_slot_epoch[0], 1, 32'(1000 * at), 16, job);
      flow_next[flow % 1024] = 32'(1000 * at + tb_payload_len);
      flow++;
      tb_set_zpayload("bc~~~~POST LIT");
      tb_submit(at, 32'(flow), 0, tb_slot_epoch[0], 1, 32'(1000 * at), 16, job);
      flow_next[flow % 1024] = 32'(1000 * at + tb_payload_len);
      flow++;
    end

    // Restart by a gap, by FLOW_START at the next offset, and no restart
    for (int mode = 0; mode < 3; mode++) begin
      tb_note(mode == 0 ? "the same cuts with a gap between the jobs"
                        : (mode == 1 ? "the same cuts with FLOW_START at the next offset" : "the same cuts without a restart"));
      for (int cut = 0; cut < 4; cut++) begin
        tb_set_zpayload({"xxxx", cut == 0 ? "~~~" : (cut == 1 ? "~" : (cut == 2 ? "PRE--" : "SPLI"))});
        submit_next(cut % 2, flow, 0, 1, 16);
        tb_set_zpayload(cut == 0 ? "~abc-" : (cut == 1 ? "abc~~" : (cut == 2 ? "POST " : "TLIT~ab")));
        if (mode == 0) js_must = 16'd1 << ST_GAP;
        tb_submit(cut % 2, 32'(flow), 0, tb_slot_epoch[0], (mode == 1) ? 1 : 0,
                  flow_next[flow % 1024] + ((mode == 0) ? 32'd7 : 32'd0), 16, job);
        tb_job_defaults();
        flow++;
      end
    end

    tb_note("zero bytes inside one job still match");
    tb_set_zpayload("q~~~~~abc~ab~a~~xbc~~ab");
    submit_next(0, flow, 0, 1, 32);
    tb_drain(200000, "restart jobs");
  endtask

  // Completion records held back by the write channel while other lanes' saves are taken,
  // so that two releases fall due together
  task automatic test_release_pair();
    ppk_ruleset rs;
    logic [31:0] data;
    int flows = 8;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(4, 7);
    rs = tb_signature_set(16, 32'h2E1E_0001);
    tb_rule2(rs, 100, LIT_EXACT, "left", LIT_EXACT, "right", 0, 400, LINK_AUTO, -1);
    tb_load(0, rs);

    for (int round = 0; round < 4; round++) begin
      tb_note($sformatf("round %0d: short jobs of %0d flows on four lanes, write channel %0d%% ready",
                        round, flows, 10 + 20 * round));
      u_mem.aw_ready_pct = 10 + 20 * round;
      u_mem.w_ready_pct = 10 + 20 * round;
      tb_hold_doorbell = 1;
      for (int i = 0; i < 12 * flows; i++) begin
        tb_random_payload($urandom_range(64, 1), "abcdefgh");
        if (i % 3 == 0) tb_plant(tb_signature(i % 16), 0);
        if (i % 5 == 0) tb_plant("left", 0);
        submit_next(i % 4, 2200 + i % flows, 0, round == 0 && i < flows, 16);
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(400000, "short jobs");
      tb_wait_idle(20000, "idle after the short jobs");
      reg_check(sl_reg(0, SL_COUNT), 32'(flows), '1, "SL_COUNT with one saved context per flow");
    end

    tb_note("FLOW_END on every flow releases the slot");
    tb_memory_stress();
    for (int f = 0; f < flows; f++) begin
      tb_random_payload(16, "abcdefgh");
      tb_submit(f % 4, 32'(2200 + f), 0, tb_slot_epoch[0], 2, flow_next[(2200 + f) % 1024], 16, job_dummy);
    end
    tb_drain(100000, "FLOW_END jobs");
    tb_wait_idle(20000, "idle at the end");
    reg_read(sl_reg(0, SL_COUNT), data);
    if (data != 0) tb_error($sformatf("SL_COUNT %0d after every flow ended", data));
  endtask
