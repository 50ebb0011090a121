// Rulesets, reference model and scoreboard hooks

  localparam int REF_FLOWS = 65536;
  localparam int PLACEMENT_RULESETS = 4096;

  // Tracker entries of the interface specification: those a job can use, and those a
  // context saves
`ifdef PPK_REDUCED
  localparam int TRACK_USABLE = 15;
  localparam int TRACK_SAVE_LIMIT = 11;
`else
  localparam int TRACK_USABLE = 94;
  localparam int TRACK_SAVE_LIMIT = 25;
`endif

  ppk_scoreboard u_sb ();

  ppk_ruleset        slot_rs [SLOTS];
  ppk_ref_flow       ref_flow [REF_FLOWS];
  int                ref_flow_id [REF_FLOWS];
  int                ref_deferred [REF_FLOWS];
  ppk_bytes          job_payload [JOBS];
  ppk_ref_job_result job_expected [JOBS];

  // Store regions handed out by the testbench, first fit among slots that are not FREE
  int                region_lit_first [SLOTS];
  int                region_lit_count [SLOTS];
  int                region_rule_first [SLOTS];
  int                region_rule_count [SLOTS];
  int                region_serial;
  bit                placement_checked [PLACEMENT_RULESETS];

  initial begin
    for (int s = 0; s < SLOTS; s++) region_lit_count[s] = 0;
    for (int s = 0; s < SLOTS; s++) region_rule_count[s] = 0;
    for (int r = 0; r < PLACEMENT_RULESETS; r++) placement_checked[r] = 0;
    region_serial = 0;
    for (int f = 0; f < REF_FLOWS; f++) begin
      ref_flow_id[f] = -1;
      ref_deferred[f] = 0;
    end
  end

  // Flow state of the reference model, one object per flow
  function automatic ppk_ref_flow tb_ref_flow(input logic [31:0] flow);
    int index;
    index = int'(flow % REF_FLOWS);
    if (ref_flow_id[index] >= 0 && ref_flow_id[index] != int'(flow))
      tb_error($sformatf("flows %0d and %0d share a reference table entry", flow, ref_flow_id[index]));
    if (ref_flow_id[index] < 0) begin
      ref_flow[index] = new();
      ref_flow_id[index] = int'(flow);
    end
    return ref_flow[index];
  endfunction

  function automatic ppk_bytes tb_payload_bytes();
    ppk_bytes bytes;
    bytes = new();
    bytes.reserve(tb_payload_len);
    for (int i = 0; i < tb_payload_len; i++) bytes.push(tb_payload[i]);
    return bytes;
  endfunction

  function automatic ppk_ref_job_result tb_run_reference(input int job, input ppk_bytes payload,
                                                         input int unsigned scanned,
                                                         input bit ctx_error);
    ppk_ref_job_result expected;
    ppk_ref_flow flow;
    ppk_ruleset rs;
    rs = slot_rs[job_slot[job]];
    flow = tb_ref_flow(job_flow[job]);
    expected = ppk_ref_run_job(rs, flow, job_offset[job], payload, job_flags[job] % 2,
                               (job_flags[job] / 2) % 2, job_slot[job], job_epoch[job], scanned,
                               ctx_error);
    expected.capacity = job_capacity[job];
    return expected;
  endfunction

  // Expected result at submission, or later when the outcome depends on injected faults
  task automatic tb_model_expect(input int job);
    int index;
    if (job_reason[job] != REASON_NONE) begin
      u_sb.sb_job_submitted(job_ring[job], int'(job_flow[job] % FLOWS), job_cookie[job],
                            job_slot[job], job_epoch[job], null);
      return;
    end
    if (slot_rs[job_slot[job]] == null) begin
      tb_error($sformatf("job %0d names slot %0d with no ruleset in the testbench", job, job_slot[job]));
      return;
    end
    index = int'(job_flow[job] % REF_FLOWS);
    void'(tb_ref_flow(job_flow[job]));
    if (job_mode[job] == EXPECT_DEFER || ref_deferred[index] > 0) begin
      job_mode[job] = EXPECT_DEFER;
      job_payload[job] = tb_payload_bytes();
      ref_deferred[index]++;
      return;
    end
    job_expected[job] = tb_run_reference(job, tb_payload_bytes(), 32'hFFFF_FFFF, 0);
    u_sb.sb_job_submitted(job_ring[job], int'(job_flow[job]), job_cookie[job], job_slot[job],
                          job_epoch[job], job_expected[job]);
  endtask

  // Hand a completion to the scoreboard
  task automatic tb_model_check(input int job);
    ppk_ref_job_result got;
    ppk_ref_match_t match;
    int unsigned scanned;
    int index;
    if (job_reason[job] != REASON_NONE) begin
      u_sb.sb_job_completed(job_ring[job], job_cookie[job], job_status[job], job_match_count[job],
                            job_written[job], job_scanned[job], job_mismatch[job], null);
      return;
    end
    if (job_mode[job] == EXPECT_DEFER) begin
      index = int'(job_flow[job] % REF_FLOWS);
      ref_deferred[index]--;
      scanned = (job_status[job][ST_DMA_ERROR] || job_status[job][ST_BUDGET]) ? job_scanned[job]
                                                                            : 32'hFFFF_FFFF;
      job_expected[job] = tb_run_reference(job, job_payload[job], scanned,
                                           job_status[job][ST_CTX_ERROR]);
      job_payload[job] = null;
      u_sb.sb_job_submitted(job_ring[job], int'(job_flow[job]), job_cookie[job], job_slot[job],
                            job_epoch[job], job_expected[job]);
    end
    got = new();
    for (int i = 0; i < int'(job_written[job]); i++) begin
      match.rule = tb_result_rule[i];
      match.end_offset = tb_result_end[i];
      got.add_match(match);
    end
    u_sb.sb_job_completed(job_ring[job], job_cookie[job], job_status[job], job_match_count[job],
                          job_written[job], job_scanned[job], job_mismatch[job], got);
  endtask

  // Forget every flow after a reset and a new generation
  task automatic tb_model_reset();
    ppk_ref_flow state;
    u_sb.sb_reset();
    for (int f = 0; f < REF_FLOWS; f++)
      if (ref_flow_id[f] >= 0) begin
        state = ref_flow[f];
        state.invalidate();
        ref_deferred[f] = 0;
        u_sb.sb_flow_dropped(ref_flow_id[f] % FLOWS);
      end
    for (int s = 0; s < SLOTS; s++) slot_rs[s] = null;
  endtask

  // Flow state after INVALIDATE
  task automatic tb_model_invalidate(input logic [31:0] flow);
    ppk_ref_flow state;
    state = tb_ref_flow(flow);
    state.invalidate();
    u_sb.sb_flow_dropped(int'(flow));
  endtask

  task automatic tb_model_report();
    u_sb.sb_report();
    if (u_sb.failed > 0) tb_errors += u_sb.failed;
  endtask

  task automatic tb_set_match_limit(input logic [31:0] limit);
    reg_write(REG_MATCH_LIMIT, limit);
    tb_match_limit = limit;
    u_sb.sb_set_match_limit(limit);
  endtask

  // Check the bank placement of a built image and fail the test on a violation
  function automatic void tb_check_placement(input ppk_ruleset rs, input string what);
    string violation;
    violation = rs.check_placement();
    if (rs.index < PLACEMENT_RULESETS) placement_checked[rs.index] = 1;
    if (violation != "")
      tb_error($sformatf("%s: placement check of the image failed: %s", what, violation));
    else if (tb_verbose)
      tb_note($sformatf("%s: placement check passed, key 0x%08h, %0d literal lines, %0d rule lines", what,
                        rs.key_used(), rs.lit_lines(), rs.rule_lines()));
  endfunction

  // Build a ruleset and check its image; returns the builder's refusal, or ""
  function automatic string tb_build(input ppk_ruleset rs, input string what);
    string message;
    message = rs.build();
    if (message != "") begin
      tb_note($sformatf("%s: image builder refused the ruleset: %s", what, message));
      if (rs.index < PLACEMENT_RULESETS) placement_checked[rs.index] = 0;
      return message;
    end
    tb_check_placement(rs, what);
    return "";
  endfunction

  // Loads are served by one process started at the end of the testbench, so that the image
  // writes, register accesses and wait are compiled once rather than at every call site
  bit              load_busy = 0;
  int unsigned     load_asked = 0;
  int unsigned     load_done = 0;
  int              load_slot;
  ppk_ruleset      load_rs;
  int              load_lit_first;
  int              load_lit_count;
  int              load_rule_first;
  int              load_rule_count;
  int              load_expected;
  bit              load_wait_done;
  int              load_half;

  task automatic tb_load_server();
    forever begin
      wait (load_asked != load_done);
      tb_load_body(load_slot, load_rs, load_lit_first, load_lit_count, load_rule_first,
                   load_rule_count, load_expected, load_wait_done, load_half);
      load_done++;
    end
  endtask

  // Build if needed, write the image and LOAD it; expected is the SL_ERROR code. The image
  // half is drawn here, in the calling test, to keep its random draws as they were.
  task automatic tb_load_regions(input int slot, input ppk_ruleset rs, input int lit_first,
                                 input int lit_count, input int rule_first, input int rule_count,
                                 input int expected, input bit wait_done);
    string message;
    if (rs.image_size() == 0) begin
      message = tb_build(rs, $sformatf("slot %0d", slot));
      if (message != "") begin
        tb_error($sformatf("image builder refused the ruleset for slot %0d: %s", slot, message));
        return;
      end
    end

    // Check every image that reaches the engine, also one built by the test itself
    if (rs.index >= PLACEMENT_RULESETS || !placement_checked[rs.index])
      tb_check_placement(rs, $sformatf("slot %0d", slot));
    while (load_busy) wait (!load_busy);
    load_busy = 1;
    load_slot = slot;
    load_rs = rs;
    load_lit_first = lit_first;
    load_lit_count = lit_count;
    load_rule_first = rule_first;
    load_rule_count = rule_count;
    load_expected = expected;
    load_wait_done = wait_done;
    load_half = $urandom_range(1, 0);
    load_asked++;
    wait (load_done == load_asked);
    load_busy = 0;
  endtask

  task automatic tb_load_body(input int slot, input ppk_ruleset rs, input int lit_first,
                              input int lit_count, input int rule_first, input int rule_count,
                              input int expected, input bit wait_done, input int half);
    logic [63:0] image;
    int beats;
    int epoch_before;
    image = IMAGE_AREA + IMAGE_STRIDE * slot + 64'h10_0000 * 8 * half;
    beats = rs.image_size() / 32;
    for (int b = 0; b < beats; b++) u_mem.write_word(image + 32 * b, rs.image_beat(b), '1);
    reg_write(sl_reg(slot, SL_IMAGE_LO), image[31:0]);
    reg_write(sl_reg(slot, SL_IMAGE_HI), image[63:32]);
    reg_write(sl_reg(slot, SL_IMAGE_LEN), 32'(beats * 32));
    reg_write(sl_reg(slot, SL_LIT_REGION), 32'(lit_first) | (32'(lit_count) << 16));
    reg_write(sl_reg(slot, SL_RULE_REGION), 32'(rule_first) | (32'(rule_count) << 16));
    epoch_before = tb_slot_epoch[slot];
    if (expected == LOAD_OK) begin
      region_lit_first[slot] = lit_first;
      region_lit_count[slot] = lit_count;
      region_rule_first[slot] = rule_first;
      region_rule_count[slot] = rule_count;
    end
    reg_write(sl_reg(slot, SL_CMD), SLOT_CMD_LOAD);
    if (expected == LOAD_BUSY) begin
      reg_check(sl_reg(slot, SL_ERROR), LOAD_BUSY, 32'hF, $sformatf("SL_ERROR[%0d] after LOAD", slot));
      return;
    end
    tb_slot_state[slot] = SLOT_LOADING;
    slot_rs[slot] = null;
    if (!wait_done) return;
    tb_wait_load(slot, rs, expected, epoch_before);
  endtask

  task automatic tb_wait_load(input int slot, input ppk_ruleset rs, input int expected,
                              input int epoch_before);
    logic [31:0] data;
    logic [31:0] error;
    longint unsigned start;
    start = tb_cycle;
    do begin
      wait_cycles(16);
      reg_read(sl_reg(slot, SL_STATE), data);
    end while (data[1:0] == SLOT_LOADING && tb_cycle - start < 400000);
    reg_read(sl_reg(slot, SL_ERROR), error);
    if (expected == LOAD_OK) begin
      if (data[1:0] != SLOT_ACTIVE || error[3:0] != LOAD_OK) begin
        tb_error($sformatf("LOAD of slot %0d: state %0d error %0d after %0d cycles", slot, data[1:0],
                           error[3:0], tb_cycle - start));

        // Keep the slot's real state, so that a test can tell the load failed
        tb_slot_state[slot] = data[1:0];
        tb_slot_epoch[slot] = data[15:8];
        return;
      end
      if (data[15:8] != 8'(epoch_before + 1))
        tb_error($sformatf("LOAD of slot %0d: epoch %0d after %0d", slot, data[15:8], epoch_before));
      tb_slot_state[slot] = SLOT_ACTIVE;
      tb_slot_epoch[slot] = data[15:8];
      slot_rs[slot] = rs;
      u_sb.sb_slot_loaded(slot, tb_slot_epoch[slot]);
      if (tb_verbose)
        tb_note($sformatf("slot %0d active, epoch %0d, %0d cycles", slot, data[15:8], tb_cycle - start));
    end else begin
      if (data[1:0] != SLOT_FREE || error[3:0] != expected[3:0])
        tb_error($sformatf("LOAD of slot %0d: state %0d error %0d, expected FREE with error %0d", slot,
                           data[1:0], error[3:0], expected));
      tb_slot_state[slot] = SLOT_FREE;
      tb_slot_epoch[slot] = data[15:8];
    end
  endtask


  function automatic int tb_find_region(input int slot, input bit literal, input int need);
    int start;
    bit moved;
    int first;
    int count;
    start = 0;
    do begin
      moved = 0;
      for (int s = 0; s < n_slots; s++) begin
        first = literal ? region_lit_first[s] : region_rule_first[s];
        count = literal ? region_lit_count[s] : region_rule_count[s];
        if (s != slot && tb_slot_state[s] != SLOT_FREE && count > 0
            && start < first + count && first < start + need) begin
          start = first + count;
          moved = 1;
        end
      end
    end while (moved);
    return start;
  endfunction

  // First free word of a region whose base is not a multiple of 64, so that region word
  // w and store word w fall in different banks. An image too large for any such base
  // takes the first fit.
  function automatic int tb_region_base(input int slot, input bit literal, input int need,
                                        input int store_words);
    int start;
    int residue;
    start = tb_find_region(slot, literal, need + 63);
    if (start + need + 63 > store_words) begin
      start = tb_find_region(slot, literal, need);
      if (start % 64 == 0)
        tb_note($sformatf("slot %0d: %s region at word %0d, a multiple of 64, because no other base fits",
                          slot, literal ? "literal" : "rule", start));
      return start;
    end
    residue = 1 + (7 * slot + 11 * region_serial + (literal ? 0 : 29)) % 63;
    return start + (residue - start % 64 + 64) % 64;
  endfunction

  // Load into regions of exactly the size the image needs
  task automatic tb_load(input int slot, input ppk_ruleset rs);
    string message;
    int lit_count;
    int rule_count;
    int lit_first;
    int rule_first;
    if (rs.image_size() == 0) begin
      message = tb_build(rs, $sformatf("slot %0d", slot));
      if (message != "") begin
        tb_error($sformatf("image builder refused the ruleset for slot %0d: %s", slot, message));
        return;
      end
    end
    lit_count = (rs.lit_words() > 0) ? rs.lit_words() : 1;
    rule_count = (rs.rule_words() > 0) ? rs.rule_words() : 1;
    lit_first = tb_region_base(slot, 1, lit_count, ppk_pkg::LIT_STORE_WORDS);
    rule_first = tb_region_base(slot, 0, rule_count, ppk_pkg::RULE_STORE_WORDS);
    region_serial++;
    if (lit_first + lit_count > ppk_pkg::LIT_STORE_WORDS || rule_first + rule_count > ppk_pkg::RULE_STORE_WORDS)
      tb_error($sformatf("no free store region for slot %0d", slot));
    if (tb_verbose)
      tb_note($sformatf("slot %0d: literal words %0d to %0d, rule words %0d to %0d", slot, lit_first,
                        lit_first + lit_count - 1, rule_first, rule_first + rule_count - 1));
    tb_load_regions(slot, rs, lit_first, lit_count, rule_first, rule_count, LOAD_OK, 1);
  endtask

  task automatic tb_retire(input int slot);
    reg_write(sl_reg(slot, SL_CMD), SLOT_CMD_RETIRE);
    tb_slot_state[slot] = SLOT_DRAINING;
  endtask

  task automatic tb_wait_slot(input int slot, input int state, input int limit, input string what);
    logic [31:0] data;
    reg_poll(sl_reg(slot, SL_STATE), 32'h3, 32'(state), limit, what, data);
    tb_slot_state[slot] = data[1:0];
  endtask

  // Ruleset construction
  function automatic ppk_component tb_comp(input ppk_lit_kind_e kind, input string text,
                                           input int gap_min, input int gap_max);
    ppk_component comp;
    comp = new(kind, text, gap_min, gap_max);
    return comp;
  endfunction

  function automatic void tb_rule1(input ppk_ruleset rs, input int id, input ppk_lit_kind_e kind,
                                   input string text);
    ppk_rule rule;
    rule = new(id);
    rule.add(tb_comp(kind, text, 0, 0));
    rs.add(rule);
  endfunction

  function automatic void tb_rule2(input ppk_ruleset rs, input int id, input ppk_lit_kind_e kind1,
                                   input string text1, input ppk_lit_kind_e kind2,
                                   input string text2, input int gap_min, input int gap_max,
                                   input ppk_link_form_e form, input int class_id);
    ppk_rule rule;
    ppk_component comp;
    rule = new(id);
    rule.add(tb_comp(kind1, text1, 0, 0));
    comp = tb_comp(kind2, text2, gap_min, gap_max);
    comp.form = form;
    if (class_id >= 0) begin
      comp.class_en = 1;
      comp.class_id = class_id;
    end
    rule.add(comp);
    rs.add(rule);
  endfunction

  // Signature text n, distinct in its last four bytes
  function automatic string tb_signature(input int n);
    return $sformatf("Zq%0dx%0dW", n * 7 + 3, n);
  endfunction

  // Copy text into the payload at a position
  function automatic void tb_plant(input string text, input int position);
    for (int i = 0; i < text.len(); i++)
      if (position + i >= 0 && position + i < tb_payload_len) tb_payload[position+i] = text[i];
  endfunction

  // A ruleset of literal signatures, rules 0 to count-1
  function automatic ppk_ruleset tb_signature_set(input int count, input bit [31:0] key);
    ppk_ruleset rs;
    rs = new(key);
    for (int n = 0; n < count; n++) tb_rule1(rs, n, LIT_EXACT, tb_signature(n));
    return rs;
  endfunction

  // Load a small ruleset if needed and run a few jobs through it
  task automatic run_smoke_jobs(input string what, input int slot);
    ppk_ruleset rs;
    int job;
    logic [31:0] next_offset [4];
    int jobs = 12;
    int plants = 3;
    if (tb_slot_state[slot] != SLOT_ACTIVE) begin
      rs = tb_signature_set(16, 32'h5EED_0000 + 32'(slot));
      tb_rule2(rs, 100, LIT_EXACT, "alpha", LIT_NOCASE, "omega", 0, 40, LINK_AUTO, -1);
      tb_load(slot, rs);
    end
    tb_note($sformatf("%s: smoke jobs on slot %0d", what, slot));
    for (int f = 0; f < 4; f++) next_offset[f] = 0;
    for (int i = 0; i < jobs; i++) begin
      tb_random_payload($urandom_range(400, 40), "abcdefghijklmnopqrstuvwxyz ");
      for (int p = 0; p < plants; p++)
        tb_plant(tb_signature($urandom_range(15, 0)), $urandom_range(tb_payload_len - 1, 0));
      tb_plant("alpha--OMEGA", $urandom_range(tb_payload_len - 1, 0));
      tb_submit(i % 2, 32'(1000 + i % 4), slot, tb_slot_epoch[slot], (i < 4) ? 1 : 0,
                next_offset[i % 4], 64, job);
      next_offset[i % 4] += tb_payload_len;
    end
    tb_drain(200000, {what, " smoke jobs"});
  endtask

  // Per-flow next stream offset for tests that continue flows
  logic [31:0] flow_next [1024];

  // Submit the payload as the next job of a flow
  task automatic submit_next(input int ring, input int flow, input int slot, input bit start,
                             input int capacity);
    int job;
    if (start) flow_next[flow % 1024] = 32'($urandom_range(1000, 0));
    tb_submit(ring, 32'(flow), slot, tb_slot_epoch[slot], start ? 1 : 0, flow_next[flow % 1024],
              capacity, job);
    flow_next[flow % 1024] += tb_payload_len;
  endtask

  // One job on a new flow with the given text, and again behind 16 bytes of filler on a
  // second flow, so that a fault at the start of a flow does not hide the case itself
  task automatic scan_text(input int flow, input int slot, input string text);
    tb_set_payload(text);
    submit_next(flow % 2, flow, slot, 1, 64);
    tb_set_payload({"................", text});
    submit_next(flow % 2, flow + 512, slot, 1, 64);
  endtask

  // Literal n of 8 bytes whose index rows spread evenly: bits of n go to value bits that
  // the row hash maps linearly onto every row, in bytes above 0x7F that case folding leaves
  function automatic ppk_component tb_spread_literal(input int n, input int gap_max);
    ppk_component comp;
    ppk_bytes bytes;
    bytes = new();
    bytes.push_string("Lit~~");
    bytes.push(8'h80 | 8'(((n >> 12) % 2) << 3));
    bytes.push(8'h80 | 8'((n >> 7) % 32));
    bytes.push(8'h80 | 8'(n % 128));
    comp = new(LIT_EXACT, "", 0, gap_max);
    comp.bytes = bytes;
    return comp;
  endfunction

  function automatic void tb_plant_spread(input int n, input int position);
    tb_plant("Lit~~", position);
    tb_payload[position+5] = 8'h80 | 8'(((n >> 12) % 2) << 3);
    tb_payload[position+6] = 8'h80 | 8'((n >> 7) % 32);
    tb_payload[position+7] = 8'h80 | 8'(n % 128);
  endfunction
