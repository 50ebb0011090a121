// Reference model self-test

module tb;
  import ppk_rule_pkg::*;
  import ppk_ref_pkg::*;

  ppk_scoreboard sb ();

  byte unsigned letter_code[4] = '{8'h61, 8'h62, 8'h63, 8'h41};
  int passed = 0;
  int failed = 0;

  ppk_ruleset rs;
  ppk_rule rule;
  ppk_component comp;
  ppk_ref_flow flow;
  ppk_ref_job_result result;
  ppk_bytes payload;

  task automatic check(bit ok, string name, string detail = "");
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  function automatic string match_list(ppk_ref_job_result r);
    string text;
    ppk_ref_match_t m;
    text = "";
    for (int i = 0; i < r.num_matches(); i++) begin
      m = r.get_match(i);
      text = {text, $sformatf("%0d@%0d ", m.rule, m.end_offset)};
    end
    return text;
  endfunction

  function automatic ppk_component literal(ppk_lit_kind_e kind, string text, int gap_min = 0, int gap_max = 0);
    ppk_component c;
    c = new(kind, text, gap_min, gap_max);
    return c;
  endfunction

  function automatic bit expects(ppk_ref_job_result r, int flag);
    bit [15:0] flags;
    flags = r.expected_flags;
    return flags[flag];
  endfunction

  function automatic bit ignores(ppk_ref_job_result r, int flag);
    bit [15:0] flags;
    flags = r.dont_care_flags;
    return flags[flag];
  endfunction

  function automatic ppk_bytes bytes_of(string text);
    ppk_bytes b;
    b = new();
    b.push_string(text);
    return b;
  endfunction

  // Run one job on a new flow and compare the match list
  task automatic scan(string name, ppk_ruleset set, string text, string expected, int unsigned offset = 0);
    ppk_ref_flow f;
    ppk_ref_job_result r;
    string got;
    f = new();
    r = ppk_ref_run_job(set, f, offset, bytes_of(text), 1, 0, 0, 1, 32'hFFFF_FFFF, 0);
    got = match_list(r);
    check(got == expected, name, $sformatf("got '%s' expected '%s'", got, expected));
  endtask

  function automatic ppk_ruleset two_part(int id, ppk_lit_kind_e first_kind, string first, ppk_lit_kind_e second_kind,
                                          string second, int gap_min, int gap_max, ppk_link_form_e form = LINK_AUTO);
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    string message;
    set = new();
    r = new(id);
    c = new(first_kind, first);
    r.add(c);
    c = new(second_kind, second, gap_min, gap_max);
    c.form = form;
    r.add(c);
    set.add(r);
    message = set.build();
    if (message != "") $display("build refused: %s", message);
    return set;
  endfunction

  function automatic string repeat_byte(string letter, int count);
    string text;
    text = "";
    for (int i = 0; i < count; i++) text = {text, letter};
    return text;
  endfunction

  function automatic string pick_letter(int i);
    if (i == 0) return "a";
    if (i == 1) return "b";
    if (i == 2) return "c";
    return "A";
  endfunction

  // Signature r ends in its own number, so the last four bytes differ
  function automatic string signature(int r);
    string text;
    text = "sig";
    for (int i = 0; i < r % 9; i++) text = {text, "k"};
    text = {text, "_", $sformatf("%0d", r)};
    return text;
  endfunction

  // Expect build() to refuse and name the limit
  task automatic refuse(string name, ppk_ruleset set, string limit);
    string message;
    message = set.build();
    check(message.len() >= limit.len() && message.substr(0, limit.len() - 1) == limit, name,
          $sformatf("build returned '%s'", message));
  endtask

  initial begin
    string message;
    string text;
    int count;
    bit ok;
    bit [255:0] beat;
    bit [63:0] entry;
    bit [127:0] rec;
    bit [127:0] state;
    bit [15:0] fire;
    bit [31:0] value;
    int row;
    int found;
    int folded;
    int previous;
    ppk_ruleset set;
    ppk_ruleset big;
    int ends[64];
    ppk_ref_job_result job_two;
    ppk_ref_job_result whole;
    ppk_bytes job_bytes;
    int position;
    int seed;
    ppk_ref_job_result got;

    $display("Model self-test");

    // Check window and counter forms on self-overlapping prefixes
    $display("-- gap forms");
    set = two_part(1, LIT_EXACT, "ababa", LIT_EXACT, "cde", 0, 0);
    scan("ababa cde window", set, "abababacde", "1@9 ");
    set = two_part(2, LIT_EXACT, "ab", LIT_EXACT, "cde", 0, 1);
    scan("ab cde window", set, "ababacde", "2@7 ");
    set = two_part(1, LIT_EXACT, "ababa", LIT_EXACT, "cde", 0, 0, LINK_COUNTER);
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("abababacde"), 1, 0, 0, 1, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "1@9 " && ignores(result, FLAG_RETRIGGER) && result.expected_flags == 0,
          "ababa cde counter may flag", match_list(result));
    rec = set.record(0);
    check(rec[51:50] == FORM_COUNTER && rec[15:12] == 0, "ababa cde counter marked in the image");
    set = two_part(2, LIT_EXACT, "ab", LIT_EXACT, "cde", 0, 1, LINK_COUNTER);
    scan("ab cde counter list", set, "ababacde", "2@7 ");

    // Check approximate literals at distance one
    $display("-- approximate literal");
    set = new();
    rule = new(7);
    comp = literal(LIT_APPROX, "abcd");
    rule.add(comp);
    set.add(rule);
    rule = new(70);
    comp = literal(LIT_EXACT, "#");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    check(message == "", "approximate ruleset builds", message);
    scan("abcd vs acd", set, "--acd--", "7@4 ");
    scan("abcd vs abd", set, "--abd--", "7@4 ");
    scan("abcd vs axcd", set, "--axcd--", "7@5 ");
    scan("abcd vs abxd", set, "--abxd--", "7@5 ");
    scan("abcd vs aybcd", set, "--aybcd--", "7@6 ");
    scan("abcd vs abycd", set, "--abycd--", "7@6 ");
    scan("abcd vs axyd", set, "--axyd--", "");
    scan("abcd vs ad", set, "--ad--", "");

    // Check the design review cases
    $display("-- design review cases");
    set = new();
    rule = new(3);
    comp = literal(LIT_EXACT, "ab");
    rule.add(comp);
    comp = literal(LIT_EXACT, "cd", 0, 4);
    comp.class_en = 1;
    comp.class_id = 0;
    rule.add(comp);
    set.add(rule);
    message = set.build();
    scan("DR-01 ab 12 cd", set, "ab12cd", "3@5 ");
    scan("DR-01 ab 1x cd", set, "ab1xcd", "");
    set = new();
    for (int b = 0; b < 256; b++) set.set_byte_class(b, set.byte_class(b) | ((b != 13 && b != 10) ? 16'h0010 : 16'h0));
    rule = new(4);
    comp = literal(LIT_EXACT, "GET");
    rule.add(comp);
    comp = literal(LIT_EXACT, "x\r\n", 0, 20);
    comp.class_en = 1;
    comp.class_id = 4;
    rule.add(comp);
    set.add(rule);
    message = set.build();
    scan("DR-01 class excludes the next literal", set, "GET abc x\r\n", "4@10 ");
    scan("DR-01 class fails in the gap", set, "GET a\nc x\r\n", "");
    text = {"abc", repeat_byte("-", 62), "xyz"};
    set = two_part(5, LIT_EXACT, "abc", LIT_EXACT, "xyz", 0, 62);
    scan("DR-02 62 bytes between", set, text, "5@67 ");
    rec = set.record(0);
    check(rec[51:50] == FORM_INTERVAL && rec[64:52] == 65, "DR-02 interval form past horizon 63",
          $sformatf("form %0d horizon %0d", rec[51:50], rec[64:52]));
    text = {"abc", repeat_byte("-", 63), "xyz"};
    scan("DR-02 63 bytes between", set, text, "");
    set = two_part(6, LIT_EXACT, "abc", LIT_EXACT, "xyz", 0, 60);
    text = {"abc", repeat_byte("-", 60), "xyz"};
    scan("DR-02 bitmap at horizon 63", set, text, "6@65 ");
    rec = set.record(0);
    check(rec[51:50] == FORM_BITMAP && rec[64:52] == 63, "DR-02 bitmap form at horizon 63");
    set = two_part(8, LIT_EXACT, "GET ", LIT_APPROX, "abcd", 0, 0);
    scan("DR-04 GET acd", set, "GET acd", "8@6 ");
    scan("DR-04 GET xabcd", set, "GET xabcd", "8@8 ");
    set = two_part(9, LIT_EXACT, "GE", LIT_APPROX, "abcd", 0, 0);
    scan("DR-04 GE then abcd over GETacd", set, "GETacd", "");

    // Check a literal split across two jobs at every alignment
    $display("-- literal across jobs");
    set = new();
    rule = new(11);
    comp = literal(LIT_NOCASE, "hello world");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    ok = 1;
    for (int split = 1; split < 11; split++) begin
      text = "xxHELLO world yy";
      flow = new();
      payload = new();
      for (int i = 0; i < 2 + split; i++) payload.push(text[i]);
      result = ppk_ref_run_job(set, flow, 1000, payload, 1, 0, 2, 5, 32'hFFFF_FFFF, 0);
      if (result.num_matches() != 0) ok = 0;
      payload = new();
      for (int i = 2 + split; i < text.len(); i++) payload.push(text[i]);
      result = ppk_ref_run_job(set, flow, 1002 + split, payload, 0, 0, 2, 5, 32'hFFFF_FFFF, 0);
      if (match_list(result) != "11@1012 " || result.expected_flags != 0) ok = 0;
    end
    check(ok, "nocase literal split at each of 10 points");

    // Check anchors
    $display("-- anchors");
    set = new();
    rule = new(12);
    comp = literal(LIT_EXACT, "abc");
    comp.offset = 10;
    comp.depth = 5;
    rule.add(comp);
    set.add(rule);
    rule = new(13);
    comp = literal(LIT_EXACT, "xy");
    comp.within_limit = 20;
    rule.add(comp);
    set.add(rule);
    message = set.build();
    scan("offset and depth", set, "abc-------abcabc---", "12@12 ");
    scan("within", set, "xy----------------xyxy", "13@1 13@19 ");

    // Check the flow context rules
    $display("-- flow contexts");
    set = two_part(20, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 10);
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("xxabcdef"), 1, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@5 " && result.expected_flags == 0 && result.scan_hi == 8, "first job");
    result = ppk_ref_run_job(set, flow, 6, bytes_of("efXcdab"), 0, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0008 && result.scan_lo == 8 && result.scan_hi == 13 && match_list(result) == "20@10 ",
          "overlap trimmed, first copy wins", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 9, bytes_of("cZab!"), 0, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0018 && result.overlap_mismatch == 1 && result.scan_lo == 13,
          "overlap mismatch counted", $sformatf("flags %h count %0d", result.expected_flags, result.overlap_mismatch));
    result = ppk_ref_run_job(set, flow, 20, bytes_of("cd"), 0, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0004 && result.num_matches() == 0, "gap restarts the flow");
    result = ppk_ref_run_job(set, flow, 22, bytes_of("abc"), 0, 0, 1, 4, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0020, "state reset on a new epoch");
    result = ppk_ref_run_job(set, flow, 25, bytes_of("d"), 0, 0, 1, 4, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@25 ", "state reset keeps the history", match_list(result));
    result = ppk_ref_run_job(set, flow, 26, bytes_of("abab"), 0, 0, 1, 5, 32'hFFFF_FFFF, 0);
    result = ppk_ref_run_job(set, flow, 30, bytes_of("cd"), 0, 0, 1, 5, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@31 ", "ends after the reset point chain");
    result = ppk_ref_run_job(set, flow, 32, bytes_of("ab"), 0, 0, 1, 5, 32'hFFFF_FFFF, 0);
    result = ppk_ref_run_job(set, flow, 34, bytes_of("cd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.num_matches() == 0, "a component before the reset point does not count");

    // Check loss tracking on a single-component rule, which makes no tracker entry
    set = new();
    rule = new(21);
    comp = literal(LIT_EXACT, "cd");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    flow = new();
    result = ppk_ref_run_job(set, flow, 100, bytes_of("abcdabcd"), 1, 0, 1, 6, 3, 0);
    check(result.aborted && result.scan_hi == 103 && ignores(result, FLAG_DMA_ERROR) && match_list(result) == "",
          "short scan after an abort");
    result = ppk_ref_run_job(set, flow, 102, bytes_of("Xcdab"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0818 && result.scan_lo == 103 && match_list(result) == "21@104 ",
          "state loss after the abort", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 107, bytes_of("cd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 1);
    check(result.expected_flags == 16'h0400 && match_list(result) == "21@108 " && flow.next_offset == 107,
          "context error scans empty and saves nothing", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 107, bytes_of("cd"), 0, 1, 1, 6, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "21@108 " && result.expected_flags == 16'h0800 && !flow.valid,
          "flow end invalidates", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 109, bytes_of("dcd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 0 && match_list(result) == "21@111 " && result.restarts, "job after flow end starts empty");

    // Check limits refused by build()
    $display("-- limits");
    set = new();
    rule = new(1);
    comp = literal(LIT_EXACT, repeat_byte("a", 65));
    rule.add(comp);
    set.add(rule);
    refuse("exact literal of 65 bytes", set, "exact literal length");
    set = new();
    rule = new(1);
    comp = literal(LIT_APPROX, "abc");
    rule.add(comp);
    comp = literal(LIT_EXACT, "z");
    rule.add(comp);
    set.add(rule);
    refuse("approximate literal of 3 bytes", set, "approximate literal length");
    set = new();
    rule = new(1);
    for (int k = 0; k < 17; k++) begin
      comp = literal(LIT_EXACT, "ab", 0, 1);
      rule.add(comp);
    end
    set.add(rule);
    refuse("17 components", set, "components per rule");
    set = new();
    for (int r = 0; r < 9; r++) begin
      rule = new(r);
      comp = literal(LIT_EXACT, "abc");
      rule.add(comp);
      set.add(rule);
    end
    refuse("9 records on one literal", set, "component records per literal");
    set = two_part(1, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 4096);
    refuse("gap of 4096", set, "gap maximum");
    set = new();
    rule = new(1);
    comp = literal(LIT_EXACT, "ab");
    comp.offset = 65536;
    rule.add(comp);
    set.add(rule);
    refuse("anchor of 65536", set, "anchors");
    set = two_part(1, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 62, LINK_BITMAP);
    refuse("bitmap at horizon 64", set, "bitmap form");
    set = new();
    rule = new(4096);
    comp = literal(LIT_EXACT, "ab");
    rule.add(comp);
    set.add(rule);
    refuse("rule number 4096", set, "rule number");
    set = new();
    count = 0;
    for (int r = 0; r < 17; r++) begin
      rule = new(r);
      if (r < 8) text = "a";
      else if (r < 16) text = "ba";
      else text = "cba";
      comp = literal(LIT_EXACT, text);
      rule.add(comp);
      set.add(rule);
    end
    refuse("17 records at one position", set, "component events per position");

    // Accept twelve records at one position and refuse thirteen
    for (int extra = 0; extra < 2; extra++) begin
      set = new();
      for (int r = 0; r < 12 + extra; r++) begin
        rule = new(r);
        if (r < 8) text = "a";
        else if (r < 12) text = "ba";
        else text = "cba";
        comp = literal(LIT_EXACT, text);
        rule.add(comp);
        set.add(rule);
      end
      if (extra == 0) begin
        message = set.build();
        check(message == "", "12 records at one position", $sformatf("build returned '%s'", message));
      end else begin
        refuse("13 records at one position", set, "component events per position");
      end
    end
    // Refuse four long literals that share an index tail, since their words exceed the
    // literal store words per position
    set = new();
    for (int r = 0; r < 4; r++) begin
      rule = new(r);
      if (r == 0) text = "index.php";
      else if (r == 1) text = "admin.php";
      else if (r == 2) text = "login.php";
      else text = "shell.php";
      comp = literal(LIT_EXACT, text);
      rule.add(comp);
      set.add(rule);
    end
    refuse("four literals of one tail", set, "literal store words at one position");

    // Accept approximate literals that can end together
    set = new();
    for (int r = 0; r < 3; r++) begin
      rule = new(r);
      if (r == 0) text = "abcdef";
      else if (r == 1) text = "abcdxf";
      else text = "abcdyf";
      comp = literal(LIT_APPROX, text);
      rule.add(comp);
      set.add(rule);
    end
    message = set.build();
    check(message == "", "three approximate literals that can end together", $sformatf("build returned '%s'", message));

    // Place a literal longer than 40 bytes within two store words
    set = new();
    for (int r = 0; r < 4; r++) begin
      rule = new(r);
      if (r < 3) text = $sformatf("short%0d", r);
      else text = {repeat_byte("L", 60), "tail"};
      comp = literal(LIT_EXACT, text);
      rule.add(comp);
      set.add(rule);
    end
    message = set.build();
    ok = message == "";
    for (int e = 0; e < 4 * (1 << set.index_rows_log2); e++) begin
      beat = set.image_beat(set.lit_beat() + e / 4);
      entry = beat[64 * (e % 4) +: 64];
      if (entry[6:1] == 6'd63 && entry[33:32] != 2'd0) ok = 0;
    end
    check(ok, "64-byte literal placed within two words", message);

    set = new();
    for (int r = 0; r < 5; r++) begin
      rule = new(r);
      comp = literal(LIT_EXACT, $sformatf("lit%0d", r));
      rule.add(comp);
      set.add(rule);
    end
    set.index_rows_log2 = 0;
    refuse("five literals in one index row", set, "index rows read");
    set = new();
    rule = new(1);
    comp = literal(LIT_APPROX, "abcd");
    rule.add(comp);
    set.add(rule);
    set.index_rows_log2 = -1;
    message = set.build();
    beat = set.image_beat(0);
    check(message == "" && beat[111:96] == 0 && set.index_rows_log2 == 0 && set.lit_words == 1 &&
          set.image_beat(set.lit_beat()) == '0, "approximate literal alone, one empty index row",
          message);
    set = new();
    for (int r = 0; r < 65; r++) begin
      rule = new(r);
      comp = literal(LIT_APPROX, $sformatf("appr%02d", r));
      rule.add(comp);
      comp = literal(LIT_EXACT, "q");
      if (r == 0) rule.add(comp);
      set.add(rule);
    end
    refuse("65 approximate literals", set, "approximate literals");

    // Decode a built image back
    $display("-- image format");
    big = new(32'hCAFE_0123);
    for (int r = 0; r < 40; r++) begin
      rule = new(100 + r);
      text = signature(r);
      if (r % 3 == 0) comp = literal(LIT_NOCASE, text);
      else comp = literal(LIT_EXACT, text);
      comp.offset = r;
      rule.add(comp);
      if (r % 10 == 1) text = "Q";
      else text = $sformatf("t%0d", r % 8);
      comp = literal(LIT_EXACT, text, 1, 2 + r);
      comp.class_en = 1;
      comp.class_id = 3;
      rule.add(comp);
      if (r % 10 == 0) begin
        comp = literal(LIT_APPROX, "needle", 0, 100);
        rule.add(comp);
      end
      big.add(rule);
    end
    message = big.build();
    check(message == "", "forty-rule image builds", message);
    beat = big.image_beat(0);
    check(beat[31:0] == 32'h494B_5050 && beat[63:32] == 1 && beat[95:64] == 32'hCAFE_0123, "header magic, version, key");
    check(beat[111:96] == 49 && beat[127:112] == 40 && beat[143:128] == 1, "header counts",
          $sformatf("literals %0d rules %0d approx %0d", beat[111:96], beat[127:112], beat[143:128]));
    check(beat[159:144] == big.index_rows_log2 && beat[175:160] == big.lit_words && beat[191:176] == big.rule_words &&
          big.image_size() == 32 * (1 + 64 + 128 + 2 + big.lit_words + big.rule_words), "header sizes and image length");
    entry = big.decoder_entry("Q");
    check(entry[15:0] == 16'h800A && entry[23:16] == "q" && entry[24] && entry[51:48] == 4, "decoder entry of Q",
          $sformatf("%h", entry));
    entry = big.decoder_entry("S");
    check(entry[23:16] == "s" && !entry[24], "decoder entry of S folds");
    entry = big.decoder_entry("Q");
    rec = big.record(entry[47:32]);
    check(rec[11:0] == 101 && rec[15:12] == 1 && rec[16] && rec[32:21] == 1 && rec[44:33] == 3 && rec[48:45] == 3 &&
          rec[49], "one-byte literal record", $sformatf("%h", rec));

    // Look a literal up by its hash
    text = signature(17);
    value = 0;
    for (int j = 0; j < 4; j++) value[8 * j +: 8] = big.fold(text[text.len() - 1 - j]);
    row = big.index_row(value, 2);
    found = -1;
    for (int step = 0; step < 2; step++) begin
      beat = big.image_beat(big.lit_beat() + (row + step) % (1 << big.index_rows_log2));
      for (int i = 0; i < 4; i++)
        if (found < 0 && beat[64 * i + 1 +: 6] == text.len() - 1 && beat[64 * i + 8 +: 16] == "17") begin
          found = i;
          entry = beat[64 * i +: 64];
        end
      if (found >= 0 || !beat[0]) step = 2;
    end
    check(found >= 0, "index lookup by the hash finds sig17");
    if (found >= 0) begin
      ok = 1;
      for (int j = 0; j < text.len(); j++)
        if (big.image_byte(32 * big.lit_beat() + 8 * entry[45:32] + j) != text[j]) ok = 0;
      check(ok, "literal bytes at the entry's granule");
      rec = big.record(entry[60:46]);
      check(rec[11:0] == 117 && rec[15:12] == 0 && !rec[16] && rec[80:65] == 17 && rec[51:50] == FORM_BITMAP &&
            rec[64:52] == 19 + 2, "component record of sig17", $sformatf("%h", rec));
    end

    // Check that every literal fires its bucket at its last byte
    $display("-- prefilter");
    text = "SIG0_ xx";
    ok = 1;
    count = 0;
    for (int r = 0; r < 40; r += 3) begin
      text = {text, "..", signature(r)};
      ends[count] = text.len() - 1;
      count++;
      text = {text, $sformatf(".t%0d", r % 8)};
      ends[count] = -(text.len() - 1);
      count++;
    end
    state = '1;
    previous = 0;
    found = 0;
    for (int i = 0; i < text.len(); i++) begin
      folded = big.fold(text[i]);
      fire = ppk_ref_prefilter_fire(big, state, previous, folded);
      state = ppk_ref_prefilter_next(big, state, previous, folded);
      previous = folded;
      for (int j = 0; j < count; j++) begin
        if (ends[j] == i && fire[15:8] == 0) ok = 0;
        if (ends[j] == -i && fire[3:0] == 0) ok = 0;
        if (ends[j] == i || ends[j] == -i) found++;
      end
    end
    check(ok && found == count, "buckets fire at literal ends", $sformatf("%0d of %0d ends seen", found, count));

    // Compare one job against the same bytes split into random jobs
    $display("-- random splits");

    // Draw small rulesets until one is within the limits
    message = "none built";
    for (int attempt = 0; attempt < 200 && message != ""; attempt++) begin
      seed = 7 + attempt;
      void'($urandom(seed));
      set = new();
      for (int r = 0; r < 6; r++) begin
        rule = new(50 + r);
        text = "";
        for (int i = 0; i < 1 + $urandom_range(2); i++) text = {text, pick_letter($urandom_range(2))};
        comp = literal(LIT_EXACT, text);
        rule.add(comp);
        if (r % 4 == 3) begin
          comp = literal(LIT_APPROX, "abca", 0, $urandom_range(5));
          rule.add(comp);
        end else if (r % 2) begin
          text = "";
          for (int i = 0; i < 2 + $urandom_range(1); i++) text = {text, pick_letter($urandom_range(2))};
          comp = literal(LIT_NOCASE, text, $urandom_range(2), 3 + $urandom_range(70));
          comp.class_en = r % 3 == 0;
          comp.class_id = 1;
          rule.add(comp);
        end
        set.add(rule);
      end
      message = set.build();
    end
    check(message == "", "a random ruleset within the limits builds", message);
    ok = 1;
    for (int trial = 0; trial < 20; trial++) begin
      payload = new();
      for (int i = 0; i < 200; i++) begin
        if ($urandom_range(9) == 0) payload.push(8'h2D);
        else payload.push(letter_code[$urandom_range(3)]);
      end
      flow = new();
      whole = ppk_ref_run_job(set, flow, 5000, payload, 1, 0, 0, 1, 32'hFFFF_FFFF, 0);
      flow = new();
      position = 0;
      text = "";
      while (position < 200) begin
        count = 1 + $urandom_range(40);
        if (position + count > 200) count = 200 - position;
        job_bytes = new();
        job_bytes.append(payload, position, count);
        result = ppk_ref_run_job(set, flow, 5000 + position, job_bytes, position == 0, 0, 0, 1, 32'hFFFF_FFFF, 0);
        text = {text, match_list(result)};
        if (result.expected_flags != 0) ok = 0;
        position += count;
      end
      if (text != match_list(whole) || whole.num_matches() == 0) ok = 0;
    end
    check(ok, "twenty payloads give the same matches whole and split");

    // Feed the scoreboard good and bad completions
    $display("-- scoreboard, four failures below are injected");
    set = two_part(30, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 3);
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("abcd-abxcd-ab"), 1, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_slot_loaded(2, 1);
    sb.sb_job_submitted(0, 9, 64'h100, 2, 1, result);
    job_two = ppk_ref_run_job(set, flow, 13, bytes_of("cd"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_job_submitted(0, 9, 64'h101, 2, 1, job_two);
    sb.sb_job_submitted(0, 9, 64'h102, 2, 1, null);
    got = new();
    got.add_match(result.get_match(0));
    got.add_match(result.get_match(1));
    count = sb.failed;
    sb.sb_job_completed(0, 64'h100, 16'h0000, 2, 2, 13, got);
    check(sb.failed == count && sb.passed > 0, "scoreboard takes a good list");
    got = new();
    got.add_match(job_two.get_match(0));
    sb.sb_job_completed(0, 64'h101, 16'h0000, 1, 1, 2, got);
    got = new();
    sb.sb_job_completed(0, 64'h102, 16'h0001, 0, 0, 0, got);
    check(sb.failed == count, "scoreboard takes a malformed job in order");
    result = ppk_ref_run_job(set, flow, 15, bytes_of("abcd"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_job_submitted(1, 9, 64'h200, 2, 1, result);
    job_two = ppk_ref_run_job(set, flow, 19, bytes_of("abcd"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_job_submitted(1, 9, 64'h201, 2, 1, job_two);
    got = new();
    got.add_match(job_two.get_match(0));
    sb.sb_job_completed(1, 64'h201, 16'h0000, 1, 1, 4, got);
    check(sb.failed == count + 1, "scoreboard flags completion out of order");
    got = new();
    sb.sb_job_completed(1, 64'h200, 16'h0000, 1, 0, 4, got);
    check(sb.failed > count + 1, "scoreboard flags a missing match");
    count = sb.failed;
    sb.sb_job_completed(1, 64'h200, 16'h0000, 1, 0, 4, got);
    check(sb.failed == count + 1, "scoreboard flags a second completion");

    // Check the prefix rule under a match limit with a tie at the last offset
    set = new();
    for (int r = 0; r < 3; r++) begin
      rule = new(40 + r);
      comp = literal(LIT_EXACT, "b");
      if (r == 1) comp = literal(LIT_EXACT, "ab");
      if (r == 2) comp = literal(LIT_EXACT, "xab");
      rule.add(comp);
      set.add(rule);
    end
    message = set.build();
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("b-xab"), 1, 0, 3, 1, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "40@0 40@4 41@4 42@4 ", "three rules end together", match_list(result));
    result.capacity = 3;
    sb.sb_slot_loaded(3, 1);
    sb.sb_job_submitted(2, 10, 64'h300, 3, 1, result);
    got = new();
    got.add_match(result.get_match(0));
    got.add_match(result.get_match(3));
    got.add_match(result.get_match(1));
    count = sb.failed;
    sb.sb_job_completed(2, 64'h300, 16'h0100, 4, 3, 5, got);
    check(sb.failed == count, "scoreboard takes any tied match at the limit");

    // Check the slot rule with a context still holding the old epoch
    sb.sb_slot_loaded(3, 2);
    check(sb.failed == count + 1, "scoreboard flags a slot rewritten under a saved context");
    sb.sb_flow_dropped(10);
    sb.sb_flow_dropped(9);
    count = sb.failed;
    sb.sb_slot_loaded(3, 3);
    check(sb.failed == count, "scoreboard takes a reload after the flow is dropped");
    sb.sb_report();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
