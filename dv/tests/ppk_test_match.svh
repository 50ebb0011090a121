// Match tests

  // Jobs whose rule must match cleanly, checked once they complete
  int must_match_job [$];
  string must_match_what [$];

  function automatic void expect_clean_match(input string what);
    must_match_job.push_back(int'((tb_job_serial - 1) % JOBS));
    must_match_what.push_back(what);
  endfunction

  function automatic void check_clean_matches();
    int job;
    for (int i = 0; i < must_match_job.size(); i++) begin
      job = must_match_job[i];
      if ((job_status[job] & ~(16'd1 << ST_OVERLAP)) != 0 || job_match_count[job] == 0)
        tb_error($sformatf("%s: job %0d status 0x%04h with %0d matches, expected a clean match",
                           must_match_what[i], job, job_status[job], job_match_count[job]));
    end
    must_match_job.delete();
    must_match_what.delete();
  endfunction

  // Both jobs of scan_text must match cleanly
  task automatic scan_text_match(input int flow, input int slot, input string text, input string what);
    tb_set_payload(text);
    submit_next(flow % 2, flow, slot, 1, 64);
    expect_clean_match(what);
    tb_set_payload({"................", text});
    submit_next(flow % 2, flow + 512, slot, 1, 64);
    expect_clean_match({what, " behind filler"});
  endtask

  task automatic test_literal();
    ppk_ruleset rs;
    int lengths [8];
    string text;
    int jobs = 60;
    tb_cycle_limit = 1500000;
    tb_memory_stress();
    tb_init(2, 5);

    tb_note("literals of 1 to 64 bytes");
    rs = new(32'hA11C_E001);
    lengths = '{2, 3, 4, 5, 8, 13, 33, 64};
    for (int n = 0; n < 48; n++) begin
      text = tb_signature(n);
      while (text.len() < lengths[n % 8]) text = {"Q", text};
      if (text.len() > lengths[n % 8]) text = text.substr(text.len() - lengths[n % 8], text.len() - 1);
      tb_rule1(rs, n, LIT_EXACT, text);
    end
    tb_rule1(rs, 60, LIT_EXACT, "#");
    tb_rule1(rs, 61, LIT_EXACT, "~+");
    tb_load(0, rs);

    tb_note($sformatf("%0d jobs over 8 flows", jobs));
    for (int i = 0; i < jobs; i++) begin
      tb_random_payload($urandom_range(1200, 1), "abcdefghijklmnopqrstuvwxyz0123456789 ");
      for (int p = $urandom_range(6, 0); p > 0; p--) begin
        text = tb_signature($urandom_range(47, 0));
        tb_plant(text, $urandom_range(tb_payload_len, 0) - text.len() / 2);
      end
      if ($urandom_range(3, 0) == 0) tb_plant("#", $urandom_range(tb_payload_len - 1, 0));
      if ($urandom_range(3, 0) == 0) tb_plant("~+", $urandom_range(tb_payload_len - 1, 0));
      submit_next(i % 2, i % 8, 0, i < 8, $urandom_range(40, 1));
    end
    tb_drain(1000000, "literal jobs");
  endtask

  // A few jobs of many matches each, drained against a short limit, so that a payload read
  // that never starts or a write burst that loses its order fails within seconds
  task automatic test_job_smoke();
    ppk_ruleset rs;
    tb_cycle_limit = 20000;
    tb_memory_stress();
    tb_init(2, 4);
    rs = tb_signature_set(16, 32'h5EED_0100);
    tb_load(0, rs);

    tb_note("8 jobs of 12 planted signatures each");
    for (int i = 0; i < 8; i++) begin
      tb_random_payload($urandom_range(600, 200), "abcdefghijklmnopqrstuvwxyz ");
      for (int p = 0; p < 12; p++)
        tb_plant(tb_signature($urandom_range(15, 0)), $urandom_range(tb_payload_len - 12, 0));
      submit_next(i % 2, 2000 + i % 4, 0, i < 4, 64);
    end
    tb_drain(8000, "jobs of many matches");
  endtask

  task automatic test_multi_component();
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    int jobs = 50;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(2, 5);

    tb_note("rules with gaps, byte classes and anchors");
    rs = new(32'h3C0A_1234);
    tb_rule2(rs, 1, LIT_EXACT, "user=", LIT_EXACT, "&pw", 1, 12, LINK_AUTO, 1);
    tb_rule2(rs, 2, LIT_EXACT, "GET", LIT_EXACT, "HTTP", 0, 200, LINK_AUTO, 3);
    tb_rule2(rs, 3, LIT_EXACT, "id:", LIT_EXACT, ";", 1, 6, LINK_AUTO, 0);
    tb_rule2(rs, 4, LIT_NOCASE, "select", LIT_NOCASE, "from", 1, 2000, LINK_INTERVAL, -1);
    tb_rule2(rs, 5, LIT_EXACT, "xy", LIT_EXACT, "zz", 0, 30, LINK_BITMAP, -1);
    rule = new(6);
    rule.add(tb_comp(LIT_EXACT, "aa1", 0, 0));
    rule.add(tb_comp(LIT_EXACT, "bb2", 0, 8));
    rule.add(tb_comp(LIT_EXACT, "cc3", 2, 100));
    rule.add(tb_comp(LIT_EXACT, "dd4", 0, 3));
    rs.add(rule);
    rule = new(7);
    comp = tb_comp(LIT_EXACT, "MAGIC", 0, 0);
    comp.offset = 4;
    comp.depth = 60;
    rule.add(comp);
    rs.add(rule);
    rule = new(8);
    rule.add(tb_comp(LIT_EXACT, "head", 0, 0));
    comp = tb_comp(LIT_EXACT, "tail", 0, 4000);
    comp.within_limit = 3000;
    rule.add(comp);
    rs.add(rule);
    tb_load(1, rs);

    for (int i = 0; i < jobs; i++) begin
      tb_random_payload($urandom_range(900, 20), "abcdxyz123 ;:=&");
      for (int p = $urandom_range(5, 1); p > 0; p--)
        case ($urandom_range(7, 0))
          0: tb_plant($sformatf("user=%0d&pw", $urandom_range(99999, 0)), $urandom_range(tb_payload_len, 0));
          1: tb_plant("GET /index.html HTTP", $urandom_range(tb_payload_len, 0));
          2: tb_plant("id:42;", $urandom_range(tb_payload_len, 0));
          3: tb_plant("SeLeCt a FROM", $urandom_range(tb_payload_len, 0));
          4: tb_plant("xyxyzzxyzz", $urandom_range(tb_payload_len, 0));
          5: tb_plant("aa1bb2--cc3dd4", $urandom_range(tb_payload_len, 0));
          6: tb_plant("MAGIC", $urandom_range(80, 0));
          default: tb_plant("head tail", $urandom_range(tb_payload_len, 0));
        endcase
      submit_next(i % 2, 10 + i % 6, 1, i < 6, 64);
    end
    tb_drain(1500000, "multi-component jobs");
  endtask

  task automatic test_nocase();
    ppk_ruleset rs;
    ppk_component comp;
    ppk_rule rule;
    int jobs = 30;
    string text;
    tb_cycle_limit = 1500000;
    tb_memory_stress();
    tb_init(2, 5);

    rs = new(32'h0C0C_A5E0);
    tb_rule1(rs, 1, LIT_NOCASE, "password");
    tb_rule1(rs, 2, LIT_NOCASE, "Ab");
    tb_rule1(rs, 3, LIT_EXACT, "Password");
    tb_rule1(rs, 4, LIT_NOCASE, "xYz");
    rule = new(5);
    comp = tb_comp(LIT_APPROX, "token", 0, 0);
    comp.nocase = 1;
    rule.add(comp);
    rs.add(rule);
    tb_load(2, rs);

    for (int i = 0; i < jobs; i++) begin
      tb_random_payload($urandom_range(600, 10), "abcdxyzABCDXYZ-");
      for (int p = $urandom_range(4, 0); p > 0; p--) begin
        case ($urandom_range(3, 0))
          0: text = "PassWord";
          1: text = "Password";
          2: text = "TOKEN";
          default: text = "tOkXn";
        endcase
        tb_plant(text, $urandom_range(tb_payload_len, 0));
      end
      submit_next(i % 2, 20 + i % 4, 2, i < 4, 64);
    end
    tb_drain(1000000, "nocase jobs");
  endtask

  task automatic test_approx_abcd();
    ppk_ruleset rs;
    string texts [6];
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 4);

    rs = new(32'hABCD_0001);
    tb_rule1(rs, 9, LIT_APPROX, "abcd");
    tb_rule1(rs, 10, LIT_EXACT, "unused-literal");
    tb_load(0, rs);

    texts = '{"acd", "abd", "axcd", "abxd", "aybcd", "abycd"};
    for (int i = 0; i < 6; i++) begin
      tb_note($sformatf("'abcd' at distance one against '%s'", texts[i]));
      scan_text_match(30 + i, 0, {"--", texts[i], "--"}, $sformatf("'abcd' against '--%s--'", texts[i]));
      scan_text_match(40 + i, 0, texts[i], $sformatf("'abcd' against '%s'", texts[i]));
      scan_text_match(50 + i, 0, {"zz", texts[i], "q", texts[i]}, $sformatf("'abcd' against '%s' twice", texts[i]));
    end
    scan_text(60, 0, "abcd abc bcd abce xbcd");
    tb_drain(400000, "approximate jobs");
    check_clean_matches();
  endtask

  // Exact and approximate candidates of one job at positions of 8,192 and above in the job,
  // where the top bit of a 14-bit position is set
  task automatic test_approx_offset();
    ppk_ruleset rs;
    string texts [4];
    int job;
    tb_cycle_limit = 2000000;
    tb_init(2, 4);

    rs = new(32'hABCD_0002);
    tb_rule1(rs, 9, LIT_APPROX, "abcd");
    tb_rule1(rs, 10, LIT_EXACT, "exact-literal");
    tb_load(0, rs);

    texts = '{"acd", "abxd", "aybcd", "abcd"};
    for (int i = 0; i < 4; i++) begin
      tb_note($sformatf("job %0d: both sources from position %0d on", i, 8192 + 1500 * i));
      tb_random_payload(16384, "wxyz ");
      for (int at = 8192 + 1500 * i; at < 16300; at += 700) begin
        tb_plant({"exact-literal ", texts[(at / 700) % 4]}, at);
      end
      tb_submit(i % 2, 32'(80 + i), 0, tb_slot_epoch[0], 1, 32'(100 * i), 512, job);
      expect_clean_match($sformatf("job %0d from position %0d", i, 8192 + 1500 * i));
    end
    tb_drain(1500000, "long jobs");
    check_clean_matches();
  endtask

  // Window forms (bitmap and intervals) must match, and the counter form must flag RETRIGGER
  task automatic counter_case(input string first, input string second, input string text,
                              input int gap_max, input int base_slot);
    ppk_ruleset window_set;
    ppk_ruleset interval_set;
    ppk_ruleset counter_set;
    string what;
    window_set = new(32'h1111_0000 + 32'(base_slot));
    tb_rule2(window_set, 1, LIT_EXACT, first, LIT_EXACT, second, 0, gap_max, LINK_BITMAP, -1);
    interval_set = new(32'h3333_0000 + 32'(base_slot));
    tb_rule2(interval_set, 1, LIT_EXACT, first, LIT_EXACT, second, 0, gap_max, LINK_INTERVAL, -1);
    counter_set = new(32'h2222_0000 + 32'(base_slot));
    tb_rule2(counter_set, 1, LIT_EXACT, first, LIT_EXACT, second, 0, gap_max, LINK_COUNTER, -1);
    tb_load(base_slot, window_set);
    tb_load(base_slot + 1, interval_set);
    tb_load(base_slot + 2, counter_set);

    for (int form = 0; form < 2; form++) begin
      what = $sformatf("'%s' then '%s' over '%s', %s form", first, second, text,
                       form ? "interval" : "bitmap");
      tb_note(what);
      scan_text_match(70 + 3 * base_slot + form, base_slot + form, text, what);
    end
    tb_note($sformatf("'%s' then '%s' over '%s', counter form", first, second, text));
    js_must = 16'd1 << ST_RETRIGGER;
    scan_text(72 + 3 * base_slot, base_slot + 2, text);
    tb_job_defaults();
  endtask

  task automatic test_counter_window();
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 4);
    counter_case("ababa", "cde", "abababacde", 3, 0);
    counter_case("ab", "cde", "ababacde", 3, 3);
    tb_drain(400000, "counter and window jobs");
    check_clean_matches();
  endtask

  // A literal split across two jobs, at every lane alignment and split point
  task automatic test_split_align();
    ppk_ruleset rs;
    string literal;
    int flow;
    int lead;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(4, 5);

    literal = "SPLIT-LITERAL";
    rs = new(32'h5B17_0000);
    tb_rule1(rs, 3, LIT_EXACT, literal);
    tb_rule2(rs, 4, LIT_EXACT, "ab", LIT_APPROX, "wxyz", 0, 2, LINK_AUTO, -1);
    tb_load(0, rs);

    flow = 100;
    for (int align = 0; align < 4; align++)
      for (int split = 1; split < literal.len(); split++) begin
        lead = 8 + 4 * $urandom_range(10, 0) + align;
        tb_random_payload(lead + split, "abcdefgh");
        tb_plant(literal.substr(0, split - 1), lead);
        flow_next[flow % 1024] = 32'(4 * $urandom_range(50, 0));
        submit_next(flow % 4, flow, 0, 0, 8);
        tb_random_payload(literal.len() - split + $urandom_range(40, 0), "abcdefgh");
        tb_plant(literal.substr(split, literal.len() - 1), 0);
        submit_next(flow % 4, flow, 0, 0, 8);
        expect_clean_match($sformatf("split at %0d, literal at lane position %0d", split, align));
        flow++;
      end
    tb_drain(1500000, "split literal jobs");
    check_clean_matches();
  endtask
