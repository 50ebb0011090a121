// Edge tests: a full approximate table and the last stream offset

  // Byte k of the bytes that end approximate literals: below 0x80, no upper-case letter,
  // none of the leading letters and none of the filler of the jobs
  function automatic byte unsigned edge_tail_byte(input int k);
    string taken;
    int count;
    taken = "bcdfghjkmnpqrstvwzxua.# ";
    count = 0;
    for (int b = 1; b < 128; b++) begin
      bit skip;
      skip = b >= "A" && b <= "Z";
      for (int i = 0; i < taken.len(); i++) if (taken[i] == b) skip = 1;
      if (skip) continue;
      if (count == k) return 8'(b);
      count++;
    end
    return 8'h7F;
  endfunction

  // Approximate literal n of 4 to 32 bytes: leading letters, then four tail bytes. Two
  // literals share at most one tail byte, so no two lie within suffix edit distance two.
  function automatic string edge_approx_text(input int n);
    string alphabet;
    string text;
    int state;
    alphabet = "bcdfghjkmnpqrstvwz";
    text = "";
    state = 7919 * (n + 1);
    for (int i = 0; i < (n * 7) % 29; i++) begin
      state = (state * 1103 + 12345) % 65521;
      text = {text, alphabet.substr(state % 18, state % 18)};
    end
    text = $sformatf("%s%c%c%c%c", text, edge_tail_byte(n % 32), edge_tail_byte(32 + (n + n / 32) % 32),
                     edge_tail_byte(64 + (n % 32) / 8), edge_tail_byte(68 + n % 8));
    return text;
  endfunction

  // Cycle of the last image read beat since read log entry first. Icarus takes no output
  // port of a function, so an unfinished image burst is left in edge_open_burst.
  bit              edge_open_burst;

  function automatic longint unsigned edge_image_last(input int first);
    longint unsigned last;
    int entry;
    last = 0;
    edge_open_burst = 0;
    for (int i = first; i < u_mem.rlog_count; i++) begin
      entry = i % 65536;
      if (u_mem.rlog_addr[entry] >= IMAGE_AREA && u_mem.rlog_addr[entry] < IMAGE_AREA + 64'h1000_0000) begin
        if (u_mem.rlog_last[entry] == 0) edge_open_burst = 1;
        else if (u_mem.rlog_last[entry] > last) last = u_mem.rlog_last[entry];
      end
    end
    return last;
  endfunction

  // Read SL_STATE back to back and note the cycle of the first ACTIVE answer
  longint unsigned edge_active_at;
  bit              edge_active_early;

  task automatic edge_watch_active(input int slot, input int first);
    logic [31:0] data;
    longint unsigned start;
    start = u_mem.now;
    edge_active_at = 0;
    edge_active_early = 0;
    do begin
      reg_read(sl_reg(slot, SL_STATE), data);
      if (data[1:0] == SLOT_ACTIVE) begin
        edge_active_at = u_mem.now;
        void'(edge_image_last(first));
        edge_active_early = edge_open_burst;
      end
    end while (edge_active_at == 0 && u_mem.now - start < 200000);
  endtask

  // LOAD of 32 approximate literals, the reduced build's whole table, then a match of each
  localparam int EDGE_APPROX = 32;

  task automatic test_approx_full();
    ppk_ruleset rs;
    string text [EDGE_APPROX];
    bit [255:0] beat;
    bit [255:0] pattern;
    string last_text;
    string literal;
    string payload;
    int last_rule;
    int last_end;
    int record;
    int first_log;
    int job;
    int last_job;
    longint unsigned image_last;
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 5);

    tb_note($sformatf("ruleset of %0d approximate literals and a few exact rules", EDGE_APPROX));
    rs = new(32'hA32F_0001);
    for (int n = 0; n < EDGE_APPROX; n++) begin
      text[n] = edge_approx_text(n);
      tb_rule1(rs, n, LIT_APPROX, text[n]);
    end
    tb_rule1(rs, 100, LIT_EXACT, "Tq");
    tb_rule1(rs, 101, LIT_EXACT, "#");
    tb_rule1(rs, 102, LIT_EXACT, "Quota9Lim");
    tb_rule2(rs, 103, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 10, LINK_AUTO, 1);
    if (tb_build(rs, "approximate literals") != "") begin
      tb_error("the image builder refused the ruleset, so the case cannot run");
      return;
    end
    beat = rs.image_beat(0);
    tb_note($sformatf("image header counts %0d approximate literals, %0d beats", beat[143:128], rs.image_size() / 32));
    if (int'(beat[143:128]) != EDGE_APPROX)
      tb_error($sformatf("image header counts %0d approximate literals, expected %0d", beat[143:128], EDGE_APPROX));

    // Take the last approximate literal of the image and its rule
    beat = rs.image_beat(rs.approx_beat() + 2 * (EDGE_APPROX - 1) + 1);
    last_text = "";
    pattern = rs.image_beat(rs.approx_beat() + 2 * (EDGE_APPROX - 1));
    for (int i = 0; i <= int'(beat[5:0]); i++) last_text = $sformatf("%s%c", last_text, pattern[8*i+:8]);
    record = int'(beat[31:16]);
    last_rule = int'(rs.record(record) & 128'hFFF);
    tb_note($sformatf("last approximate literal '%s' of rule %0d", last_text, last_rule));

    tb_note("LOAD into slot 0, reading SL_STATE back to back");
    first_log = u_mem.rlog_count;
    fork
      tb_load(0, rs);
      edge_watch_active(0, first_log);
    join
    wait_cycles(200);
    image_last = edge_image_last(first_log);
    tb_note($sformatf("SL_STATE first read ACTIVE at cycle %0d, last image read beat at cycle %0d", edge_active_at,
                      image_last));
    if (edge_active_at == 0) tb_error("slot 0 never read ACTIVE");
    else if (edge_active_early || edge_open_burst || image_last > edge_active_at)
      tb_error($sformatf("slot 0 read ACTIVE at cycle %0d, before its last image read beat at cycle %0d",
                         edge_active_at, image_last));
    if (tb_slot_state[0] != SLOT_ACTIVE) begin
      tb_error("no jobs run, because the slot did not load");
      return;
    end

    // The shortened literal ends at its full length, behind two bytes of filler
    tb_note("the last approximate literal with its last byte deleted");
    payload = {"..", last_text.substr(0, last_text.len() - 2), ".."};
    tb_set_payload(payload);
    tb_submit(0, 32'd2500, 0, tb_slot_epoch[0], 1, 32'd0, 64, last_job);

    tb_note("every approximate literal with one edit, then the exact rules");
    for (int n = 0; n < EDGE_APPROX; n++) begin
      literal = text[n];
      case (n % 3)
        0: payload = {"x ", literal.substr(0, literal.len() - 2), " x"};
        1: payload = {"x ", literal.substr(0, 1), "u", literal.substr(2, literal.len() - 1), " x"};
        default: payload = {"x ", literal.substr(0, 0), "a", literal.substr(2, literal.len() - 1), " x"};
      endcase
      tb_set_payload(payload);
      tb_submit(n % 2, 32'(2501 + n), 0, tb_slot_epoch[0], 1, 32'd0, 64, job);
      expect_clean_match($sformatf("approximate literal %0d '%s'", n, text[n]));
    end
    tb_set_payload("..Tq..#..Quota9Lim..ab12cd..abxycd..");
    tb_submit(0, 32'd2540, 0, tb_slot_epoch[0], 1, 32'd0, 64, job);
    expect_clean_match("exact rules");
    tb_drain(100000, "jobs of the approximate literals");

    tb_note($sformatf("last literal job: status 0x%04h, %0d matches", job_status[last_job], job_match_count[last_job]));
    last_end = last_text.len();
    if (job_status[last_job] != 0 || job_match_count[last_job] == 0
        || u_mem.read64(job_result_addr[last_job]) != {16'h0, 16'(last_rule), 32'(last_end)})
      tb_error($sformatf("last approximate literal: status 0x%04h, %0d matches, first record 0x%016h, expected rule %0d at %0d",
                         job_status[last_job], job_match_count[last_job], u_mem.read64(job_result_addr[last_job]),
                         last_rule, last_text.len()));
    check_clean_matches();
  endtask

  // A job whose last byte is at 2^32 - 1, then jobs of other flows on its lane
  task automatic test_offset_top();
    ppk_ruleset rs;
    int top_job;
    int near_job;
    int other_job [4];
    logic [63:0] record;
    tb_cycle_limit = 120000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'h0FF5_0001);
    tb_rule1(rs, 1, LIT_EXACT, "abc");
    tb_rule1(rs, 2, LIT_EXACT, "end");
    tb_load(0, rs);

    tb_note("'.....end' at stream offset 0xFFFFFFF8, then four jobs of other flows");
    tb_hold_doorbell = 1;
    tb_set_payload(".....end");
    tb_submit(0, 32'd2600, 0, tb_slot_epoch[0], 1, 32'hFFFF_FFF8, 16, top_job);
    for (int i = 0; i < 4; i++) begin
      tb_set_payload("xxabcxxendxx");
      tb_submit(0, 32'(2601 + i), 0, tb_slot_epoch[0], 1, 32'd0, 16, other_job[i]);
    end
    tb_set_payload("....abc");
    tb_submit(0, 32'd2605, 0, tb_slot_epoch[0], 1, 32'hFFFF_FFF8, 16, near_job);
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(40000, "the job at the last offset and the jobs behind it");

    record = u_mem.read64(job_result_addr[top_job]);
    tb_note($sformatf("job at the last offset: status 0x%04h, %0d matches, first record 0x%016h",
                      job_status[top_job], job_match_count[top_job], record));
    if (job_state[top_job] != JOB_DONE || job_status[top_job] != 0 || job_match_count[top_job] != 1
        || record != 64'h0000_0002_FFFF_FFFF)
      tb_error("job at the last offset: expected a clean record with rule 2 at end offset 0xFFFFFFFF");
    for (int i = 0; i < 4; i++)
      if (job_state[other_job[i]] != JOB_DONE || job_status[other_job[i]] != 0 || job_match_count[other_job[i]] != 2)
        tb_error($sformatf("job of flow %0d behind it: state %0d status 0x%04h with %0d matches, expected 2 clean",
                           2601 + i, job_state[other_job[i]], job_status[other_job[i]], job_match_count[other_job[i]]));
    if (job_state[near_job] != JOB_DONE || job_status[near_job] != 0 || job_match_count[near_job] != 1)
      tb_error($sformatf("job ending at 0xFFFFFFFE: status 0x%04h with %0d matches, expected 1 clean",
                         job_status[near_job], job_match_count[near_job]));
  endtask
