// Design review cases

  int job_dummy;

  task automatic test_dr01();
    ppk_ruleset digits;
    ppk_ruleset line;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 4);

    tb_note("'ab', gap 0 to 4 of digits, 'cd'");
    digits = new(32'hD201_0001);
    tb_rule2(digits, 3, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 4, LINK_AUTO, 0);
    tb_load(0, digits);
    scan_text(1, 0, "ab12cd");
    scan_text(2, 0, "ab1xcd");
    scan_text(3, 0, "xxab1234cdab12345cd");

    tb_note("a class that excludes a byte of the next literal");
    line = new(32'hD201_0002);
    for (int b = 0; b < 256; b++)
      line.set_byte_class(b, line.byte_class(b) | ((b != 13 && b != 10) ? 16'h0010 : 16'h0));
    tb_rule2(line, 4, LIT_EXACT, "GET", LIT_EXACT, "x\r\n", 0, 20, LINK_AUTO, 4);
    tb_load(1, line);
    scan_text(4, 1, "GET abc x\r\n");
    scan_text(5, 1, "GET a\nc x\r\n");
    scan_text(6, 1, "GETx\r\nGET x\r\n");
    tb_drain(400000, "DR-01 jobs");
  endtask

  task automatic test_dr02();
    ppk_ruleset interval_set;
    ppk_ruleset bitmap_set;
    string filler;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 4);

    interval_set = new(32'hD202_0001);
    tb_rule2(interval_set, 5, LIT_EXACT, "abc", LIT_EXACT, "xyz", 0, 62, LINK_AUTO, -1);
    tb_load(0, interval_set);
    bitmap_set = new(32'hD202_0002);
    tb_rule2(bitmap_set, 6, LIT_EXACT, "abc", LIT_EXACT, "xyz", 0, 60, LINK_AUTO, -1);
    tb_load(1, bitmap_set);

    for (int between = 59; between <= 64; between++) begin
      filler = "";
      for (int i = 0; i < between; i++) filler = {filler, "-"};
      tb_note($sformatf("%0d bytes between, both forms", between));
      scan_text(10 + between, 0, {"abc", filler, "xyz"});
      scan_text(80 + between, 1, {"abc", filler, "xyz"});
    end
    tb_drain(400000, "DR-02 jobs");
  endtask

  // Many flows through the context cache with slow, reordered write responses
  task automatic test_dr03();
    ppk_ruleset rs;
    int flows = 256;
    int passes = 4;
    string text;
    logic [31:0] misses;
    tb_cycle_limit = 8000000;
    tb_memory_stress();
    u_mem.set_latency(4, 80, 100, 400);
    tb_init(4, 6);

    rs = tb_signature_set(64, 32'hD203_0001);
    tb_rule2(rs, 200, LIT_EXACT, "left", LIT_EXACT, "right", 0, 300, LINK_AUTO, -1);
    tb_load(0, rs);

    for (int pass = 0; pass < passes; pass++) begin
      tb_note($sformatf("pass %0d over %0d flows", pass, flows));
      for (int f = 0; f < flows; f++) begin
        tb_random_payload($urandom_range(300, 16), "abcdefghij ");
        text = tb_signature(f % 64);
        tb_plant(text.substr(0, text.len() / 2 - 1), tb_payload_len - text.len() / 2);
        if (pass > 0) tb_plant(text.substr(text.len() / 2, text.len() - 1), 0);
        if (f % 3 == 0) tb_plant("right", $urandom_range(tb_payload_len - 5, 0));
        if (f % 5 == 0) tb_plant("left", tb_payload_len - 4);
        submit_next(f % 4, 300 + f, 0, pass == 0, 16);
      end
    end
    tb_drain(6000000, "DR-03 jobs");
    tb_perf(PERF_CTX_MISSES, misses);
    tb_note($sformatf("context cache misses %0d", misses));
    if (misses < 32'(flows)) tb_error($sformatf("only %0d context misses over %0d flows", misses, flows));
  endtask

  task automatic test_dr04();
    ppk_ruleset get_set;
    ppk_ruleset ge_set;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 4);

    get_set = new(32'hD204_0001);
    tb_rule2(get_set, 8, LIT_EXACT, "GET ", LIT_APPROX, "abcd", 0, 0, LINK_AUTO, -1);
    tb_load(0, get_set);
    ge_set = new(32'hD204_0002);
    tb_rule2(ge_set, 9, LIT_EXACT, "GE", LIT_APPROX, "abcd", 0, 0, LINK_AUTO, -1);
    tb_load(1, ge_set);

    scan_text(1, 0, "GET acd");
    scan_text(2, 0, "GET xabcd");
    scan_text(3, 0, "GET abcd");
    scan_text(4, 0, "GETacd");
    scan_text(5, 1, "GETacd");
    scan_text(6, 1, "GEabcd");
    tb_drain(400000, "DR-04 jobs");
  endtask

  // A job that waits in the window keeps its slot from draining
  task automatic test_dr06();
    ppk_ruleset old_set;
    ppk_ruleset new_set;
    ppk_ruleset long_set;
    logic [31:0] data;
    int waiting;
    int job;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    u_mem.set_latency(150, 250, 2, 40);
    tb_init(2, 4);

    long_set = tb_signature_set(8, 32'hD206_0001);
    old_set = new(32'hD206_0002);
    tb_rule1(old_set, 1, LIT_EXACT, "older");
    new_set = new(32'hD206_0003);
    tb_rule1(new_set, 2, LIT_EXACT, "newer");
    tb_load(1, long_set);
    tb_load(2, old_set);

    tb_note("a long job of the flow on slot 1, then a job for slot 2 behind it");
    tb_random_payload(48000, "abcdefgh");
    submit_next(0, 7, 1, 1, 16);
    tb_random_payload(200, "abcdefgh");
    tb_plant("older", 50);
    tb_plant("newer", 100);
    tb_submit(0, 32'd7, 2, tb_slot_epoch[2], 2, flow_next[7], 16, job);
    flow_next[7] += tb_payload_len;
    waiting = int'((tb_job_serial - 1) % JOBS);
    reg_poll(jr_reg(0, JR_HEAD), 32'hFFFF, 32'h2, 20000, "descriptors fetched", data);
    wait_cycles(100);
    if (job_state[waiting] != JOB_PENDING) tb_error("the waiting job finished before RETIRE");

    tb_note("RETIRE slot 2 while its job waits");
    tb_retire(2);
    // The slot may go FREE a little before the record reaches memory, so allow for that
    while (job_state[waiting] == JOB_PENDING) begin
      reg_read(sl_reg(2, SL_STATE), data);
      if (data[1:0] != SLOT_DRAINING) begin
        for (int i = 0; i < 2000 && job_state[waiting] == JOB_PENDING; i++) @(posedge clk);
        if (job_state[waiting] == JOB_PENDING)
          tb_error($sformatf("slot 2 state %0d while its job waits", data[1:0]));
        break;
      end
      wait_cycles(50);
    end
    tb_drain(2000000, "long job and waiting job");
    tb_wait_slot(2, SLOT_FREE, 20000, "slot 2 FREE after its job");

    tb_note("reload slot 2 and use it from the same flow");
    tb_load(2, new_set);
    tb_random_payload(100, "abcdefgh");
    tb_plant("older", 10);
    tb_plant("newer", 60);
    submit_next(0, 7, 2, 1, 16);
    tb_drain(200000, "job on the reloaded slot");
  endtask

  // A malformed job never overtakes an older job of its flow
  task automatic test_dr07();
    ppk_ruleset rs;
    int job;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    u_mem.set_latency(100, 200, 2, 40);
    tb_init(2, 5);
    rs = tb_signature_set(8, 32'hD207_0001);
    tb_load(0, rs);

    for (int round = 0; round < 3; round++) begin
      tb_note($sformatf("round %0d: lanes full, then a valid and a malformed job of one flow", round));
      for (int f = 0; f < 2 * LANES + 2; f++) begin
        tb_random_payload(6000, "abcdefgh");
        submit_next(1, 40 + f, 0, round == 0, 16);
      end
      tb_random_payload(300, "abcdefgh");
      tb_plant(tb_signature(3), 100);
      submit_next(0, 9, 0, round == 0, 16);
      tb_random_payload(300, "abcdefgh");
      tb_submit(0, 32'd9, 0, tb_slot_epoch[0] + 1, 0, flow_next[9], 16, job);
      tb_random_payload(300, "abcdefgh");
      tb_plant(tb_signature(4), 10);
      submit_next(0, 9, 0, 0, 16);
      tb_drain(2000000, "DR-07 round");
    end
  endtask

  // Contexts saved before a reset are never trusted
  task automatic test_dr09();
    ppk_ruleset rs;
    logic [31:0] data;
    logic [63:0] header;
    logic [31:0] old_generation;
    tb_cycle_limit = 1000000;
    tb_memory_stress();
    tb_init(2, 4);
    rs = new(32'hD209_0001);
    tb_rule1(rs, 1, LIT_EXACT, "straddle");
    tb_rule2(rs, 2, LIT_EXACT, "first", LIT_EXACT, "second", 0, 400, LINK_AUTO, -1);
    tb_load(0, rs);

    tb_note("flows saved on slot 0, then FLUSH");
    for (int f = 0; f < 4; f++) begin
      tb_random_payload(200, "abcdefgh");
      tb_plant("first", 150);
      tb_plant("stra", 196);
      submit_next(0, 60 + f, 0, 1, 16);
    end
    tb_drain(200000, "jobs before reset");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
    old_generation = tb_generation;
    header = u_mem.read64(CTX_AREA + 1024 * 60);
    if (header[0] != 1'b1 || header[63:32] != old_generation)
      tb_error($sformatf("context of flow 60 after FLUSH has header 0x%016h", header));

    tb_note("reset, reload slot 0, continue the flows");
    tb_reset(10, 1);
    tb_init(2, 4);
    rs = new(32'hD209_0002);
    tb_rule1(rs, 1, LIT_EXACT, "straddle");
    tb_rule2(rs, 2, LIT_EXACT, "first", LIT_EXACT, "second", 0, 400, LINK_AUTO, -1);
    tb_load(0, rs);
    reg_check(sl_reg(0, SL_STATE), 32'h0102, 32'hFF03, "slot 0 ACTIVE with epoch 1 again");
    for (int f = 0; f < 4; f++) begin
      tb_random_payload(100, "abcdefgh");
      tb_plant("ddle", 0);
      tb_plant("second", 20);
      tb_submit(f % 2, 32'(60 + f), 0, tb_slot_epoch[0], 0, flow_next[60 + f], 16, job_dummy);
    end
    tb_drain(200000, "jobs after reset");
  endtask

  // A failed context read keeps the old context and its slot reference
  task automatic test_dr10();
    ppk_ruleset rs;
    logic [31:0] data;
    logic [63:0] context_addr;
    int evict = 3 * CTX_CACHE_ENTRIES;
    int target = 77;
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(2, 6);
    rs = tb_signature_set(8, 32'hD210_0001);
    tb_load(3, rs);
    tb_load(4, rs);

    tb_note("save a context for the flow, then push it out of the cache");
    tb_random_payload(300, "abcdefgh");
    tb_plant(tb_signature(1), 20);
    submit_next(0, target, 3, 1, 16);
    tb_drain(100000, "first job");
    for (int f = 0; f < evict; f++) begin
      tb_random_payload(64, "abcdefgh");
      tb_submit(f % 2, 32'(2000 + f), 4, tb_slot_epoch[4], 1, 32'd0, 4, job_dummy);
    end
    tb_drain(1000000, "eviction jobs");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);

    tb_note("context read error on the next job of the flow");
    context_addr = tb_ctx_base + 1024 * target;
    u_mem.add_error(context_addr, context_addr + 1024, 0, 2'b10, -1);
    tb_random_payload(300, "abcdefgh");
    tb_plant(tb_signature(2), 40);
    js_mode = EXPECT_DEFER;
    js_allow = 16'd1 << ST_CTX_ERROR;
    js_must = 16'd1 << ST_CTX_ERROR;
    submit_next(0, target, 3, 0, 16);
    tb_job_defaults();
    tb_drain(200000, "job with the context read error");
    u_mem.clear_errors();
    reg_check(REG_ERR_STATUS, 32'h1 << ERR_CTX_READ, 32'h1 << ERR_CTX_READ, "ERR_STATUS context read error");
    reg_read(REG_ERR_ADDR_LO, data);
    if (data < context_addr[31:0] || data >= context_addr[31:0] + 1024)
      tb_error($sformatf("ERR_ADDR_LO 0x%08h outside the context at 0x%016h", data, context_addr));
    reg_write(REG_ERR_STATUS, 32'h3F);
    reg_check(REG_ERR_STATUS, 32'h0, 32'h3F, "ERR_STATUS cleared");

    tb_note("retire the slot: it drains only once the flow is invalidated");
    tb_retire(3);
    wait_cycles(2000);
    reg_check(sl_reg(3, SL_STATE), SLOT_DRAINING, 32'h3, "slot 3 held by the saved context");
    reg_write(REG_CTX_CMD, CTX_CMD_INVALIDATE | (32'(target) << 8));
    tb_model_invalidate(32'(target));
    tb_wait_slot(3, SLOT_FREE, 50000, "slot 3 FREE after INVALIDATE");
    reg_check(sl_reg(3, SL_COUNT), 32'h0, '1, "SL_COUNT of the free slot");
  endtask

  // The largest image, and loads the engine must refuse
  task automatic test_dr13();
    ppk_ruleset big;
    ppk_ruleset little;
    ppk_rule rule;
    string text;
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(2, 4);

    tb_note("building 4,096 rules over 8,192 literals of 8 bytes");
    big = new(32'hD213_0001);
    for (int r = 0; r < 4096; r++) begin
      rule = new(r);
      rule.add(tb_spread_literal(2 * r, 0));
      rule.add(tb_spread_literal(2 * r + 1, 16));
      big.add(rule);
    end
    text = tb_build(big, "largest ruleset");
    if (text != "") tb_error($sformatf("builder refused the largest ruleset: %s", text));
    tb_note($sformatf("image %0d bytes, %0d literal words, %0d rule words", big.image_size(),
                      big.lit_words(), big.rule_words()));
    tb_load_regions(0, big, 0, 4096, 5, 8192, LOAD_OK, 1);
    for (int i = 0; i < 8; i++) begin
      tb_random_payload(400, "abcdefgh");
      tb_plant_spread(2 * i * 97, 100);
      tb_plant_spread(2 * i * 97 + 1, 110);
      tb_submit(i % 2, 32'(90 + i), 0, tb_slot_epoch[0], 3, 32'(100 + 50 * i), 16, job_dummy);
    end
    tb_drain(400000, "jobs on the largest ruleset");

    tb_note("loads that must be refused");
    little = tb_signature_set(4, 32'hD213_0002);
    text = tb_build(little, "little ruleset");
    tb_load_regions(1, little, 4000, 64, 8192, 64, LOAD_REGION_OVERLAP, 1);
    tb_load_regions(1, little, 100, 64, 100, 64, LOAD_REGION_OVERLAP, 1);
    tb_load_regions(0, little, 0, 64, 8192, 64, LOAD_BUSY, 1);
    reg_check(sl_reg(0, SL_STATE), SLOT_ACTIVE, 32'h3, "slot 0 still ACTIVE after refused LOAD");
    tb_retire(0);
    tb_wait_slot(0, SLOT_FREE, 200000, "largest ruleset retired");
    tb_load_regions(1, little, 4090, 64, 8192, 64, LOAD_REGION_FIT, 1);
    tb_load_regions(1, little, 100, 64, 16380, 64, LOAD_REGION_FIT, 1);
    tb_load_regions(1, little, 0, 0, 8192, 64, LOAD_REGION_FIT, 1);
    tb_load_bad_image(1, little);

    tb_note("the region the largest ruleset left, then traffic");
    tb_load_regions(1, little, 4000, 64, 8197, 64, LOAD_OK, 1);
    for (int i = 0; i < 4; i++) begin
      tb_random_payload(200, "abcdefgh");
      tb_plant(tb_signature(i), 50);
      submit_next(i % 2, 120 + i, 1, 1, 16);
    end
    tb_drain(200000, "jobs on the little ruleset");
  endtask

  // Corrupt the length, then the magic, of a good image
  task automatic tb_load_bad_image(input int slot, input ppk_ruleset rs);
    logic [63:0] image;
    logic [31:0] length;
    image = IMAGE_AREA + IMAGE_STRIDE * slot;
    length = 32'(rs.image_size());
    for (int b = 0; b < rs.image_size() / 32; b++) u_mem.write_word(image + 32 * b, rs.image_beat(b), '1);
    reg_write(sl_reg(slot, SL_IMAGE_LO), image[31:0]);
    reg_write(sl_reg(slot, SL_IMAGE_HI), image[63:32]);
    reg_write(sl_reg(slot, SL_LIT_REGION), 32'd4000 | (32'd64 << 16));
    reg_write(sl_reg(slot, SL_RULE_REGION), 32'd8192 | (32'd64 << 16));
    reg_write(sl_reg(slot, SL_IMAGE_LEN), length + 32);
    reg_write(sl_reg(slot, SL_CMD), SLOT_CMD_LOAD);
    tb_wait_load(slot, rs, LOAD_BAD_LENGTH, tb_slot_epoch[slot]);
    reg_write(sl_reg(slot, SL_IMAGE_LEN), length);
    u_mem.write32(image, 32'h1234_5678);
    reg_write(sl_reg(slot, SL_CMD), SLOT_CMD_LOAD);
    tb_wait_load(slot, rs, LOAD_BAD_MAGIC, tb_slot_epoch[slot]);
  endtask

  // Plant a literal ending at stream position last in a job of its own, and check its match count
  task automatic version_anchor_job(input int flow, input string text, input int last, input int expected);
    int job;
    tb_random_payload(32, "-");
    tb_plant(text, 10);
    tb_submit(flow % 2, 32'(flow), 0, tb_slot_epoch[0], 3, 32'(last - text.len() + 1 - 10), 16, job);
    tb_drain(20000, $sformatf("%s ending at %0d", text, last));
    if (job_status[job] != 0 || job_match_count[job] != expected)
      tb_error($sformatf("%s ending at %0d: status 0x%04h with %0d matches, expected status 0 and %0d", text, last,
                         job_status[job], job_match_count[job], expected));
  endtask

  // LOAD refuses an image whose header says version 2 or 3, then takes the current version
  task automatic test_image_version();
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    logic [63:0] image;
    string text;
    string name[6] = '{"AAnc", "BBnc", "CCnc", "DDnc", "EEnc", "FFnc"};
    int offset[6] = '{50, 50, 60000, 0, 0, 65535};
    int depth[6] = '{100, 100, 10000, 30, 0, 65535};
    int within_limit[6] = '{120, 200, 0, 0, 40, 0};
    int limit[6] = '{120, 150, 70000, 30, 40, 131070};
    int job;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 5);

    // Build anchored rules and two interval links
    rs = new(32'h1A6E_0003);
    for (int b = 0; b < 256; b++)
      if ((b >= "a" && b <= "z") || (b >= "A" && b <= "Z") || b == "-") rs.set_byte_class(b, 16'hFFFF);
      else if (b == ".") rs.set_byte_class(b, 16'h0000);
    for (int c = 0; c < 6; c++) begin
      rule = new(10 + c);
      comp = tb_comp(LIT_EXACT, name[c], 0, 0);
      comp.offset = offset[c];
      comp.depth = depth[c];
      comp.within_limit = within_limit[c];
      rule.add(comp);
      rs.add(rule);
    end
    tb_rule2(rs, 20, LIT_EXACT, "ab", LIT_EXACT, "cd", 20, 200, LINK_INTERVAL, 3);
    tb_rule2(rs, 21, LIT_EXACT, "ef", LIT_EXACT, "gh", 0, 3000, LINK_INTERVAL, -1);
    text = tb_build(rs, "anchored ruleset");
    if (text != "") tb_error($sformatf("builder refused the anchored ruleset: %s", text));

    image = IMAGE_AREA;
    for (int b = 0; b < rs.image_size() / 32; b++) u_mem.write_word(image + 32 * b, rs.image_beat(b), '1);
    for (int version = 2; version <= 3; version++) begin
      tb_note($sformatf("LOAD of the image with version %0d in its header", version));
      u_mem.write32(image + 4, 32'(version));
      reg_write(sl_reg(0, SL_IMAGE_LO), image[31:0]);
      reg_write(sl_reg(0, SL_IMAGE_HI), image[63:32]);
      reg_write(sl_reg(0, SL_IMAGE_LEN), 32'(rs.image_size()));
      reg_write(sl_reg(0, SL_LIT_REGION), 32'd5 | (32'(rs.lit_words()) << 16));
      reg_write(sl_reg(0, SL_RULE_REGION), 32'd7 | (32'(rs.rule_words()) << 16));
      reg_write(sl_reg(0, SL_CMD), SLOT_CMD_LOAD);
      tb_wait_load(0, rs, LOAD_BAD_MAGIC, tb_slot_epoch[0]);
    end

    tb_note($sformatf("LOAD of the same image with version %0d", ppk_rule_pkg::IMAGE_VERSION));
    tb_load_regions(0, rs, 5, rs.lit_words(), 7, rs.rule_words(), LOAD_OK, 1);

    tb_note("anchored literals before the offset, at the last end below the limit and at the limit");
    for (int c = 0; c < 6; c++) begin
      if (offset[c] > 0) version_anchor_job(3100 + 3 * c, name[c], offset[c] + 2, 0);
      version_anchor_job(3101 + 3 * c, name[c], limit[c] - 1, 1);
      version_anchor_job(3102 + 3 * c, name[c], limit[c], 0);
    end

    tb_note("gap of 19, 20 and 20 with a failing byte before 'cd'");
    tb_set_payload({"ab", {19{"-"}}, "cd"});
    tb_submit(0, 32'd3120, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    tb_drain(20000, "gap of 19");
    if (job_status[job] != 0 || job_match_count[job] != 0)
      tb_error($sformatf("gap of 19: status 0x%04h with %0d matches, expected none", job_status[job],
                         job_match_count[job]));
    tb_set_payload({"ab", {20{"-"}}, "cd"});
    tb_submit(0, 32'd3121, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    tb_drain(20000, "gap of 20");
    if (job_status[job] != 0 || job_match_count[job] != 1 || u_mem.read64(job_result_addr[job]) != 64'h14_0000_0017)
      tb_error($sformatf("gap of 20: status 0x%04h with %0d matches, expected rule 20 at 23", job_status[job],
                         job_match_count[job]));
    tb_set_payload({"ab", {10{"-"}}, ".", {9{"-"}}, "cd"});
    tb_submit(0, 32'd3122, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    tb_drain(20000, "gap of 20 with a failing byte");
    if (job_status[job] != 0 || job_match_count[job] != 0)
      tb_error($sformatf("gap of 20 with a failing byte: status 0x%04h with %0d matches, expected none",
                         job_status[job], job_match_count[job]));

    tb_note("'ef' at 0 and 1,500 of a gap up to 3,000, then 'gh' at 1,000 and 4,400");
    tb_random_payload(4410, "-");
    tb_plant("ef", 0);
    tb_plant("ef", 1500);
    tb_plant("gh", 1000);
    tb_plant("gh", 4400);
    tb_submit(1, 32'd3123, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    tb_drain(100000, "wide gap");
    if (job_status[job] != 0 || job_match_count[job] != 2)
      tb_error($sformatf("wide gap: status 0x%04h with %0d matches, expected status 0 and 2", job_status[job],
                         job_match_count[job]));
  endtask

  // DR-17: a loss in one job is carried to the later jobs of the flow
  task automatic test_loss_carry();
    ppk_ruleset rs;
    logic [31:0] data;
    logic [127:0] header;
    logic [31:0] loss_at;
    int job;
    int far_job;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'hD217_0001);
    tb_rule2(rs, 1, LIT_EXACT, "ab", LIT_EXACT, "cde", 0, 3, LINK_COUNTER, -1);
    tb_rule1(rs, 2, LIT_EXACT, "mark");
    tb_load(0, rs);

    tb_note("a re-trigger at the end of a job, then the lost match at the start of the next");
    tb_set_payload("mark----------ababa");
    js_must = 16'd1 << ST_RETRIGGER;
    submit_next(0, 1800, 0, 1, 16);
    loss_at = flow_next[1800 % 1024] - 1;
    tb_set_payload("cde mark");
    js_must = 16'd1 << ST_STATE_LOSS;
    submit_next(0, 1800, 0, 0, 16);
    tb_job_defaults();
    tb_drain(100000, "re-trigger and the next job");

    tb_note("the saved context records the loss offset");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
    header = {u_mem.read64(tb_ctx_base + 1024 * 1800 + 8), u_mem.read64(tb_ctx_base + 1024 * 1800)};
    if (header[1] != 1'b1 || header[127:96] != loss_at)
      tb_error($sformatf("context of flow 1800: loss_valid %0d loss_offset %0d, expected 1 and %0d",
                         header[1], header[127:96], loss_at));

    tb_note("jobs within the longest rule span of the loss carry STATE_LOSS, later ones do not");
    tb_random_payload(40000, "defgh ");
    js_must = 16'd1 << ST_STATE_LOSS;
    submit_next(1, 1800, 0, 0, 16);
    tb_random_payload(30000, "defgh ");
    js_must = 16'd1 << ST_STATE_LOSS;
    submit_next(1, 1800, 0, 0, 16);
    tb_job_defaults();
    tb_set_payload("mark cde ab cde");
    submit_next(1, 1800, 0, 0, 16);
    far_job = int'((tb_job_serial - 1) % JOBS);
    tb_drain(400000, "jobs across the rule span");
    if (job_status[far_job][ST_STATE_LOSS])
      tb_error($sformatf("job %0d at offset %0d, past loss offset %0d plus 66,560, has STATE_LOSS", far_job,
                         job_offset[far_job], loss_at));

    tb_note("a payload read error is a loss too, and FLOW_START ends it");
    tb_random_payload(3000, "defgh");
    submit_next(0, 1801, 0, 1, 16);
    tb_random_payload(3000, "defgh");
    js_mode = EXPECT_DEFER;
    js_allow = 16'd1 << ST_DMA_ERROR;
    js_must = 16'd1 << ST_DMA_ERROR;
    js_fault_resp = 2'b10;
    submit_next(0, 1801, 0, 0, 16);
    job = int'((tb_job_serial - 1) % JOBS);
    tb_job_defaults();
    tb_drain(100000, "job with a payload error");
    u_mem.clear_errors();
    flow_next[1801 % 1024] = job_offset[job] + job_scanned[job];
    tb_set_payload("cde mark");
    js_must = 16'd1 << ST_STATE_LOSS;
    submit_next(0, 1801, 0, 0, 16);
    tb_job_defaults();
    tb_set_payload("mark");
    tb_submit(0, 32'd1801, 0, tb_slot_epoch[0], 1, flow_next[1801 % 1024], 16, job);
    flow_next[1801 % 1024] += 4;
    tb_set_payload("cde");
    submit_next(0, 1801, 0, 0, 16);
    far_job = int'((tb_job_serial - 1) % JOBS);
    tb_drain(100000, "jobs after the payload error");
    if (job_status[far_job][ST_STATE_LOSS])
      tb_error("STATE_LOSS after the flow restarted with FLOW_START");
  endtask

  // DR-18: one flow fills the tracker while the next flow's saved entries load
  task automatic test_two_flow_tracker();
    ppk_ruleset rs;
    ppk_rule rule;
    int second [LANES];
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(4, 5);
    rs = new(32'hD218_0001);
    for (int r = 0; r < 120; r++) begin
      rule = new(r);
      rule.add(tb_spread_literal(2 * r, 0));
      rule.add(tb_spread_literal(2 * r + 1, 3000));
      rs.add(rule);
    end
    for (int r = 0; r < 20; r++) begin
      rule = new(200 + r);
      rule.add(tb_spread_literal(400 + 2 * r, 0));
      rule.add(tb_spread_literal(401 + 2 * r, 3000));
      rs.add(rule);
    end
    tb_load(0, rs);

    tb_note("flows B save 20 live entries each");
    for (int lane = 0; lane < LANES; lane++) begin
      tb_random_payload(400, "abcdefgh");
      for (int r = 0; r < 20; r++) tb_plant_spread(400 + 2 * r, 200 + 9 * r);
      submit_next(lane, 1900 + lane, 0, 1, 16);
    end
    tb_drain(200000, "jobs that save entries");

    tb_note("flows A open 120 entries, each followed in its lane by a job of a flow B");
    for (int round = 0; round < 3; round++) begin
      tb_hold_doorbell = 1;
      for (int lane = 0; lane < LANES; lane++) begin
        tb_random_payload(1400, "abcdefgh");
        for (int r = 0; r < 120; r++) tb_plant_spread(2 * r, 200 + 9 * r);
        js_allow = 16'd1 << ST_OVERFLOW;
        submit_next(lane, 1910 + 4 * round + lane, 0, 1, 16);
        tb_job_defaults();
        tb_random_payload(400, "abcdefgh");
        for (int r = 0; r < 20; r++) tb_plant_spread(401 + 2 * r, 10 + 9 * r);
        submit_next(lane, 1900 + lane, 0, 0, 64);
        second[lane] = int'((tb_job_serial - 1) % JOBS);
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(400000, "filling flows and restoring flows");
      for (int lane = 0; lane < LANES; lane++)
        tb_note($sformatf("round %0d: filling flow %0d status 0x%04h, flow %0d status 0x%04h with %0d matches",
                          round, 1910 + 4 * round + lane, job_status[(second[lane] + JOBS - 1) % JOBS],
                          1900 + lane, job_status[second[lane]], job_match_count[second[lane]]));
      for (int lane = 0; lane < LANES; lane++) begin
        if (!job_status[(second[lane] + JOBS - 1) % JOBS][ST_OVERFLOW])
          tb_error($sformatf("round %0d: filling flow %0d opened 120 entries without OVERFLOW",
                             round, 1910 + 4 * round + lane));
        if (job_status[second[lane]] != 16'h0)
          tb_error($sformatf("round %0d: flow %0d completed with status 0x%04h after a full tracker",
                             round, 1900 + lane, job_status[second[lane]]));
        if (job_match_count[second[lane]] != 20)
          tb_error($sformatf("round %0d: flow %0d found %0d of its 20 matches", round, 1900 + lane,
                             job_match_count[second[lane]]));
      end

      // Open the entries again for the next round
      for (int lane = 0; lane < LANES; lane++) begin
        tb_random_payload(400, "abcdefgh");
        for (int r = 0; r < 20; r++) tb_plant_spread(400 + 2 * r, 200 + 9 * r);
        submit_next(lane, 1900 + lane, 0, 1, 16);
      end
      tb_drain(200000, "jobs that save entries again");
    end
  endtask

  // Matches of one joined pair: one per class whose bytes fill the whole gap
  function automatic int split_expected(input ppk_ruleset rs, input string leading,
                                        input string trailing);
    string gap;
    int count;
    bit fits;
    bit [15:0] classes;
    if (leading.substr(0, 1) == "ab" && trailing.substr(trailing.len() - 2, trailing.len() - 1) == "cd"
        || leading.substr(0, 1) == "pq" && trailing.substr(trailing.len() - 2, trailing.len() - 1) == "rs")
      gap = {leading.substr(2, leading.len() - 1), trailing.substr(0, trailing.len() - 3)};
    else
      return 0;
    count = 0;
    for (int c = 0; c < 8; c++) begin
      fits = 1;
      for (int b = 0; b < gap.len(); b++) begin
        classes = rs.byte_class(gap[b]);
        fits &= classes[c];
      end
      count += fits;
    end
    return count;
  endfunction

  // DR-21: class failures of one job gate the gap into the next, per class, after a switch
  task automatic test_split_class();
    ppk_ruleset rs;
    string leading [6];
    string trailing [4];
    int flow;
    int first_job;
    int matched;
    int expected;
    int group_expected [2];
    int group_matched [2];
    int job;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 6);
    rs = new(32'hD221_0001);
    for (int b = 0; b < 256; b++) begin
      bit [15:0] bits;
      bits = rs.byte_class(b);
      bits[4] = (b == "x");
      bits[5] = (b == "y");
      bits[6] = (b == "x" || b == "y");
      bits[7] = (b != "z");
      rs.set_byte_class(b, bits);
    end
    for (int c = 0; c < 8; c++) begin
      tb_rule2(rs, c, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 20, LINK_AUTO, c);
      tb_rule2(rs, 10 + c, LIT_EXACT, "pq", LIT_EXACT, "rs", 0, 600, LINK_INTERVAL, c);
    end
    tb_load(0, rs);

    leading = '{"ab12", "abxy", "abx1", "ab z", "pqyyx", "pq7 "};
    trailing = '{"3cd", "xcd", "rs", "yrs"};
    flow = 2000;
    for (int evict = 0; evict < 2; evict++) begin
      tb_note(evict ? "contexts restored from memory" : "contexts restored from the cache");
      for (int i = 0; i < 6; i++)
        for (int j = 0; j < 4; j++) begin
          tb_random_payload(40, "ghijkl");
          tb_plant(leading[i], 40 - leading[i].len());
          submit_next(flow % 2, flow, 0, 1, 64);
          flow++;
        end
      tb_drain(200000, "first jobs");
      if (evict) begin
        for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
          tb_random_payload(32, "ghijkl");
          tb_submit(f % 2, 32'(2100 + f), 0, tb_slot_epoch[0], 1, 32'd0, 4, job_dummy);
        end
        tb_drain(600000, "jobs of other flows");
      end else begin
        for (int f = 0; f < 8; f++) begin
          tb_random_payload(32, "ghijkl");
          tb_submit(f % 2, 32'(2100 + f), 0, tb_slot_epoch[0], 3, 32'd0, 4, job_dummy);
        end
      end
      flow -= 24;
      first_job = int'(tb_job_serial % JOBS);
      for (int i = 0; i < 6; i++)
        for (int j = 0; j < 4; j++) begin
          tb_random_payload(30, "ghijkl");
          tb_plant(trailing[j], 0);
          submit_next(flow % 2, flow, 0, 0, 64);
          flow++;
        end
      tb_drain(200000, "second jobs");
      matched = 0;
      for (int j = first_job; j < first_job + 24; j++) matched += job_match_count[j % JOBS];
      tb_note($sformatf("%0d matches over the 24 joined pairs", matched));

      // Each pair's count from the classes of its gap bytes, by rule group
      group_expected = '{0, 0};
      group_matched = '{0, 0};
      for (int i = 0; i < 6; i++)
        for (int j = 0; j < 4; j++) begin
          job = (first_job + 4 * i + j) % JOBS;
          expected = split_expected(rs, leading[i], trailing[j]);
          group_expected[i / 4] += expected;
          group_matched[i / 4] += job_match_count[job];
          if (job_match_count[job] != 32'(expected))
            tb_error($sformatf("pair '%s' then '%s': %0d matches, %0d classes fill the gap",
                               leading[i], trailing[j], job_match_count[job], expected));
        end
      tb_note($sformatf("'ab' rules %0d of %0d expected matches, 'pq' rules %0d of %0d",
                        group_matched[0], group_expected[0], group_matched[1], group_expected[1]));
      if (group_expected[0] == 0 || group_expected[1] == 0)
        tb_error("a rule group has no expected match, so the pairs test nothing");
    end
  endtask

  // Literal m of set s is spread literal hitless_n[s][m], picked so that no index row
  // of 1,024 holds more than four, which keeps each set at 2,048 literal words
  int hitless_n [2][4096];

  function automatic void hitless_pick(input int set, input bit [31:0] key);
    int fill [1024];
    bit [31:0] value;
    int row;
    int count;
    for (int r = 0; r < 1024; r++) fill[r] = 0;
    count = 0;
    for (int n = 0; n < 8192 && count < 4096; n++) begin
      value = {8'h7E, 8'h80 | 8'(((n >> 12) % 2) << 3), 8'h80 | 8'((n >> 7) % 32), 8'h80 | 8'(n % 128)};
      row = int'(ppk_rule_pkg::index_hash(value, 2, key)) % 1024;
      if (fill[row] < 4) begin
        fill[row]++;
        hitless_n[set][count] = n;
        count++;
      end
    end
    if (count < 4096) tb_error($sformatf("set %0d: only %0d literals fit four to a row", set, count));
  endfunction

  function automatic ppk_component hitless_literal(input int set, input int m, input int gap_max);
    ppk_component comp;
    ppk_bytes bytes;
    comp = tb_spread_literal(hitless_n[set][m], gap_max);
    bytes = comp.bytes;
    bytes.set(1, set ? "y" : "i");
    return comp;
  endfunction

  function automatic void hitless_plant(input int set, input int m, input int position);
    tb_plant_spread(hitless_n[set][m], position);
    tb_payload[position+1] = set ? "y" : "i";
  endfunction

  // A ruleset of 4,096 rules of four components over 4,096 literals
  function automatic ppk_ruleset hitless_set(input int set);
    ppk_ruleset rs;
    ppk_rule rule;
    rs = new(32'hD213_1000 + 32'(set));
    hitless_pick(set, rs.key);
    rs.set_rows_log2(3, 10);
    for (int r = 0; r < 4096; r++) begin
      rule = new(r);
      for (int k = 0; k < 4; k++) rule.add(hitless_literal(set, (r + k) % 4096, (k == 0) ? 0 : 16));
      rs.add(rule);
    end
    return rs;
  endfunction

  // Jobs of flows that plant chains of either set
  task automatic hitless_jobs(input int slot, input int count, input string what);
    int r;
    for (int i = 0; i < count; i++) begin
      tb_random_payload($urandom_range(400, 150), "abcdefgh");
      for (int p = 0; p < 2; p++) begin
        r = $urandom_range(4095, 0);
        for (int k = 0; k < 4; k++) hitless_plant(p, (r + k) % 4096, 10 + 60 * p + 12 * k);
      end
      submit_next(i % 2, 2300 + i % 6, slot, flow_next[(2300 + i % 6) % 1024] == 0, 32);
    end
    tb_note($sformatf("%s: %0d jobs submitted", what, count));
  endtask

  // DR-13: replace a ruleset of the largest pair by another without stopping traffic
  task automatic test_hitless_replace();
    ppk_ruleset sets [2];
    ppk_ruleset rs;
    int set_words [2];
    string text;
    int lit_words;
    tb_cycle_limit = 6000000;
    tb_memory_stress();
    tb_init(2, 6);
    for (int f = 0; f < 6; f++) flow_next[(2300 + f) % 1024] = 0;

    // Reach members through a plain handle, because Icarus generates no code for a member
    // of an element of an array of class handles
    for (int s = 0; s < 2; s++) begin
      tb_note($sformatf("building set %0d: 4,096 rules of four components", s));
      rs = hitless_set(s);
      text = tb_build(rs, $sformatf("set %0d", s));
      if (text != "") tb_error($sformatf("builder refused set %0d: %s", s, text));
      tb_note($sformatf("set %0d: %0d literal words, %0d rule words", s, rs.lit_words(),
                        rs.rule_words()));
      if (rs.rule_words() != 8192)
        tb_error($sformatf("set %0d needs %0d rule words, not the 8,192 of its region", s,
                           rs.rule_words()));
      sets[s] = rs;
      set_words[s] = rs.lit_words();
    end
    lit_words = set_words[0];
    if (set_words[1] != lit_words || 2 * lit_words > ppk_pkg::LIT_STORE_WORDS)
      tb_error($sformatf("the two sets need %0d and %0d literal words, which do not fit side by side",
                         lit_words, set_words[1]));
    tb_load_regions(0, sets[0], 0, lit_words, 0, 8192, LOAD_OK, 1);
    hitless_jobs(0, 12, "traffic on slot 0");

    tb_note("LOAD set 1 into slot 1 beside it while slot 0 scans");
    fork
      hitless_jobs(0, 12, "traffic on slot 0 during the load");
      tb_load_regions(1, sets[1], lit_words, lit_words, 8192, 8192, LOAD_OK, 1);
    join
    tb_note("move traffic to slot 1 and retire slot 0");
    hitless_jobs(1, 12, "traffic on slot 1");
    tb_retire(0);
    hitless_jobs(1, 12, "traffic on slot 1 while slot 0 drains");
    tb_drain(2000000, "jobs of the first replacement");
    tb_wait_slot(0, SLOT_FREE, 100000, "slot 0 FREE once every flow moved");

    tb_note("and back: set 0 into slot 0 while slot 1 scans");
    fork
      hitless_jobs(1, 12, "traffic on slot 1 during the load");
      tb_load_regions(0, sets[0], 0, lit_words, 0, 8192, LOAD_OK, 1);
    join
    hitless_jobs(0, 12, "traffic on slot 0 again");
    tb_retire(1);
    tb_drain(2000000, "jobs of the second replacement");
    tb_wait_slot(1, SLOT_FREE, 100000, "slot 1 FREE once every flow moved");
  endtask
