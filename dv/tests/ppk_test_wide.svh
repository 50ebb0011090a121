// Wide gaps, end limits and restored intervals

  localparam int WIDE_STREAM = 72000;
  localparam int WIDE_RULES = 16;
  localparam int WIDE_CASES = 128;
  localparam int WIDE_MATCHES = 4096;
  localparam int WIDE_HELD = 16;
  localparam int WIDE_CAPACITY = 64;

  // Rules as the specification states them, component k of rule r at 2r + k
  int           wide_rules = 0;
  int           wide_id [WIDE_RULES];
  int           wide_parts [WIDE_RULES];
  int           wide_gap_min [WIDE_RULES];
  int           wide_gap_max [WIDE_RULES];
  int           wide_class [WIDE_RULES];
  ppk_link_form_e wide_form [WIDE_RULES];
  string        wide_text [2*WIDE_RULES];
  int           wide_offset [2*WIDE_RULES];
  int           wide_depth [2*WIDE_RULES];
  int           wide_within [2*WIDE_RULES];
  ppk_ruleset   wide_rs;

  // Stream of the flow under test, from stream offset wide_base
  byte unsigned wide_stream [WIDE_STREAM];
  int           wide_fails [WIDE_STREAM+1];
  longint       wide_base;
  int           wide_len;

  // Matches of the stream by the specification, the most disjoint intervals held at
  // once, and the first end that opened a fifth
  int           wide_found;
  int           wide_found_rule [WIDE_MATCHES];
  longint       wide_found_end [WIDE_MATCHES];
  int           wide_most;
  longint       wide_fifth;
  longint       wide_held_lo [WIDE_HELD];
  longint       wide_held_hi [WIDE_HELD];

  // Jobs and what the specification expects of each
  int           wide_cases = 0;
  string        wide_case_name [WIDE_CASES];
  int           wide_case_job [WIDE_CASES];
  bit           wide_case_overflow [WIDE_CASES];
  int           wide_case_intervals [WIDE_CASES];
  int           wide_case_first [WIDE_CASES];
  int           wide_case_count [WIDE_CASES];
  int           wide_expects = 0;
  int           wide_expect_rule [WIDE_MATCHES];
  longint       wide_expect_end [WIDE_MATCHES];

  // Add a rule of one component, or of two when second is not empty; returns its index
  function automatic int wide_rule(input int id, input string first, input string second, input int gap_min,
                                   input int gap_max, input int class_id, input ppk_link_form_e form);
    int r;
    r = wide_rules;
    wide_rules++;
    wide_id[r] = id;
    wide_parts[r] = (second.len() > 0) ? 2 : 1;
    wide_gap_min[r] = gap_min;
    wide_gap_max[r] = gap_max;
    wide_class[r] = class_id;
    wide_form[r] = form;
    wide_text[2*r] = first;
    wide_text[2*r+1] = second;
    for (int k = 0; k < 2; k++) begin
      wide_offset[2*r+k] = 0;
      wide_depth[2*r+k] = 0;
      wide_within[2*r+k] = 0;
    end
    return r;
  endfunction

  function automatic void wide_anchor(input int r, input int k, input int offset, input int depth,
                                      input int within_limit);
    wide_offset[2*r+k] = offset;
    wide_depth[2*r+k] = depth;
    wide_within[2*r+k] = within_limit;
  endfunction

  // Build the ruleset of the rule table, letters in every class and '.' in none
  function automatic ppk_ruleset wide_ruleset(input bit [31:0] key);
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    rs = new(key);
    track_letter_classes(rs);
    for (int r = 0; r < wide_rules; r++) begin
      rule = new(wide_id[r]);
      for (int k = 0; k < wide_parts[r]; k++) begin
        comp = tb_comp(LIT_EXACT, wide_text[2*r+k], (k > 0) ? wide_gap_min[r] : 0, (k > 0) ? wide_gap_max[r] : 0);
        comp.offset = wide_offset[2*r+k];
        comp.depth = wide_depth[2*r+k];
        comp.within_limit = wide_within[2*r+k];
        if (k > 0) begin
          comp.form = wide_form[r];
          if (wide_class[r] >= 0) begin
            comp.class_en = 1;
            comp.class_id = wide_class[r];
          end
        end
        rule.add(comp);
      end
      rs.add(rule);
    end
    return rs;
  endfunction

  // Start a stream of filler bytes at a stream offset
  function automatic void wide_begin(input longint base, input int length, input byte unsigned filler);
    wide_base = base;
    wide_len = length;
    for (int i = 0; i < length; i++) wide_stream[i] = filler;
  endfunction

  function automatic void wide_put(input string text, input longint offset);
    for (int i = 0; i < text.len(); i++) wide_stream[offset-wide_base+i] = text[i];
  endfunction

  // Plant the first literal of rule r so that it ends at count offsets, spacing apart
  function automatic void wide_ends(input int r, input longint first_end, input int spacing, input int count);
    for (int n = 0; n < count; n++)
      wide_put(wide_text[2*r], first_end + longint'(n) * spacing - wide_text[2*r].len() + 1);
  endfunction

  function automatic bit wide_holds(input string text, input int i);
    if (i < 0 || i + text.len() > wide_len) return 0;
    for (int j = 0; j < text.len(); j++)
      if (wide_stream[i+j] != text[j]) return 0;
    return 1;
  endfunction

  // Anchors of component c over the substring [first, last]
  function automatic bit wide_anchored(input int c, input longint first, input longint last);
    if (first < wide_offset[c]) return 0;
    if (wide_depth[c] != 0 && last > longint'(wide_offset[c]) + wide_depth[c] - 1) return 0;
    if (wide_within[c] != 0 && last > longint'(wide_within[c]) - 1) return 0;
    return 1;
  endfunction

  // Find the stream's matches and merged intervals by the specification, rule by rule
  function automatic void wide_spec();
    bit [15:0] bits;
    string first;
    string last_text;
    int first_len;
    int last_len;
    int last;
    int end_first;
    int held;
    int kept;
    longint position;
    longint low;
    longint high;
    bit found;
    wide_found = 0;
    wide_most = 0;
    wide_fifth = -1;
    for (int r = 0; r < wide_rules; r++) begin
      first = wide_text[2*r];
      last = 2 * r + wide_parts[r] - 1;
      last_text = wide_text[last];
      first_len = first.len();
      last_len = last_text.len();

      // Count the bytes that fail the link's class
      wide_fails[0] = 0;
      if (wide_parts[r] == 2 && wide_class[r] >= 0)
        for (int i = 0; i < wide_len; i++) begin
          bits = wide_rs.byte_class(wide_stream[i]);
          wide_fails[i+1] = wide_fails[i] + (bits[wide_class[r]] ? 0 : 1);
        end
      else
        for (int i = 0; i < wide_len; i++) wide_fails[i+1] = 0;

      // Take every end of the last component with an earlier component in its gap
      for (int i = 0; i + last_len <= wide_len; i++) begin
        if (!wide_holds(last_text, i) || !wide_anchored(last, wide_base + i, wide_base + i + last_len - 1)) continue;
        found = (wide_parts[r] == 1);
        for (int gap = wide_gap_min[r]; gap <= wide_gap_max[r] && !found && wide_parts[r] == 2; gap++) begin
          end_first = i - 1 - gap;
          if (end_first - first_len + 1 < 0) break;
          if (wide_holds(first, end_first - first_len + 1)
              && wide_anchored(2 * r, wide_base + end_first - first_len + 1, wide_base + end_first)
              && wide_fails[i] == wide_fails[end_first+1])
            found = 1;
        end
        if (found && wide_found < WIDE_MATCHES) begin
          wide_found_rule[wide_found] = wide_id[r];
          wide_found_end[wide_found] = wide_base + i + last_len - 1;
          wide_found++;
        end
      end

      // Walk the link's intervals of allowed starts: a failing byte clips the starts of
      // the ends before it to that byte, an interval whose last start can begin no match
      // ending at the new end is gone, and intervals that overlap or abut are one
      if (wide_parts[r] < 2) continue;
      held = 0;
      for (int i = 0; i < wide_len; i++) begin
        position = wide_base + i;
        if (wide_fails[i+1] != wide_fails[i]) begin
          kept = 0;
          for (int h = 0; h < held; h++) begin
            high = (wide_held_hi[h] < position) ? wide_held_hi[h] : position;
            if (wide_held_lo[h] <= high) begin
              wide_held_lo[kept] = wide_held_lo[h];
              wide_held_hi[kept] = high;
              kept++;
            end
          end
          held = kept;
        end
        if (i < first_len - 1 || !wide_holds(first, i - first_len + 1)
            || !wide_anchored(2 * r, position - first_len + 1, position))
          continue;
        kept = 0;
        for (int h = 0; h < held; h++)
          if (wide_held_hi[h] + last_len - 1 >= position) begin
            wide_held_lo[kept] = wide_held_lo[h];
            wide_held_hi[kept] = wide_held_hi[h];
            kept++;
          end
        held = kept;
        low = position + 1 + wide_gap_min[r];
        high = position + 1 + wide_gap_max[r];
        if (held > 0 && low <= wide_held_hi[held-1] + 1) begin
          if (high > wide_held_hi[held-1]) wide_held_hi[held-1] = high;
        end else if (held < WIDE_HELD) begin
          wide_held_lo[held] = low;
          wide_held_hi[held] = high;
          held++;
        end
        if (held > wide_most) wide_most = held;
        if (held > 4 && (wide_fifth < 0 || position < wide_fifth)) wide_fifth = position;
      end
    end
  endfunction

  // Submit stream bytes from index first as the flow's next job, and note what the
  // specification expects of it
  task automatic wide_job(input int flow, input string name, input int first, input int length, input bit start);
    int job;
    int c;
    longint low;
    longint high;
    tb_payload_len = length;
    for (int i = 0; i < length; i++) tb_payload[i] = wide_stream[first+i];
    low = wide_base + first;
    high = low + length;
    tb_submit(flow % 2, 32'(flow), 0, tb_slot_epoch[0], start ? 1 : 0, 32'(low), WIDE_CAPACITY, job);
    if (wide_cases >= WIDE_CASES) begin
      tb_error("more jobs than the case table holds");
      return;
    end
    if (wide_fifth >= 0 && wide_fifth < low)
      tb_error($sformatf("%s: follows a job that sets OVERFLOW, which no case expects", name));
    c = wide_cases;
    wide_cases++;
    wide_case_name[c] = name;
    wide_case_job[c] = job;
    wide_case_overflow[c] = (wide_fifth >= low && wide_fifth < high);
    wide_case_intervals[c] = wide_most;
    wide_case_first[c] = wide_expects;
    for (int m = 0; m < wide_found; m++)
      if (wide_found_end[m] >= low && wide_found_end[m] < high && wide_expects < WIDE_MATCHES) begin
        wide_expect_rule[wide_expects] = wide_found_rule[m];
        wide_expect_end[wide_expects] = wide_found_end[m];
        wide_expects++;
      end
    wide_case_count[c] = wide_expects - wide_case_first[c];
  endtask

  // The whole stream as one job of a new flow
  task automatic wide_flow(input int flow, input string name);
    wide_spec();
    wide_job(flow, name, 0, wide_len, 1);
  endtask

  // The stream as two jobs of a new flow, cut at a stream offset
  task automatic wide_split(input int flow, input string name, input longint cut);
    wide_spec();
    wide_job(flow, {name, ", job 1"}, 0, int'(cut - wide_base), 1);
    wide_job(flow, {name, ", job 2"}, int'(cut - wide_base), wide_len - int'(cut - wide_base), 0);
  endtask

  // One literal of rule r at a stream offset, in a job of its own flow
  task automatic wide_place(input int flow, input int r, input longint start);
    string text;
    text = wide_text[2*r];
    wide_begin((start >= 40) ? start - 40 : 0, 100, ".");
    wide_put(text, start);
    wide_flow(flow, $sformatf("rule %0d '%s' at %0d to %0d", wide_id[r], text, start, start + text.len() - 1));
  endtask

  // Compare the model's match list, or the engine's records, with case c's
  function automatic string wide_differ(input int c, input bit engine);
    ppk_ref_job_result model;
    ppk_ref_match_t match;
    logic [63:0] record;
    int job;
    int count;
    int rule;
    longint last;
    bit seen;
    job = wide_case_job[c];
    model = job_expected[job];
    count = engine ? int'(job_written[job]) : ((model == null) ? 0 : model.num_matches());
    for (int m = 0; m < count; m++) begin
      if (engine) begin
        record = u_mem.read64(job_result_addr[job] + 8 * m);
        rule = int'(record[47:32]);
        last = longint'(record[31:0]);
      end else begin
        match = model.get_match(m);
        rule = int'(match.rule);
        last = longint'(match.end_offset);
      end
      seen = 0;
      for (int e = wide_case_first[c]; e < wide_case_first[c] + wide_case_count[c]; e++)
        if (wide_expect_rule[e] == rule && wide_expect_end[e] == last) seen = 1;
      if (!seen) return $sformatf("rule %0d at %0d, which the specification does not give", rule, last);
    end
    for (int e = wide_case_first[c]; e < wide_case_first[c] + wide_case_count[c]; e++) begin
      seen = 0;
      for (int m = 0; m < count; m++) begin
        if (engine) begin
          record = u_mem.read64(job_result_addr[job] + 8 * m);
          rule = int'(record[47:32]);
          last = longint'(record[31:0]);
        end else begin
          match = model.get_match(m);
          rule = int'(match.rule);
          last = longint'(match.end_offset);
        end
        if (wide_expect_rule[e] == rule && wide_expect_end[e] == last) seen = 1;
      end
      if (!seen) return $sformatf("no rule %0d at %0d", wide_expect_rule[e], wide_expect_end[e]);
    end
    return "";
  endfunction

  // Check every case's status and matches against the specification and the model
  task automatic wide_check();
    logic [15:0] expected;
    string differ;
    int job;
    int failed;
    failed = 0;
    for (int c = 0; c < wide_cases; c++) begin
      job = wide_case_job[c];
      expected = wide_case_overflow[c] ? (16'd1 << ST_OVERFLOW) : 16'h0;
      differ = wide_differ(c, 0);
      if (differ != "") tb_error($sformatf("%s: the model gives %s", wide_case_name[c], differ));
      tb_note($sformatf("%s: status 0x%04h with %0d matches, expected 0x%04h with %0d, %0d intervals at most",
                        wide_case_name[c], job_status[job], job_match_count[job], expected, wide_case_count[c],
                        wide_case_intervals[c]));
      if (job_status[job] != expected) begin
        failed++;
        tb_error($sformatf("%s: status 0x%04h, expected 0x%04h with %0d intervals at most", wide_case_name[c],
                           job_status[job], expected, wide_case_intervals[c]));
        continue;
      end
      if (expected != 0) continue;
      differ = wide_differ(c, 1);
      if (differ == "" && job_match_count[job] != 32'(wide_case_count[c])) differ = "the listed matches";
      if (differ != "") begin
        failed++;
        tb_error($sformatf("%s: %0d matches, expected %0d, engine gives %s", wide_case_name[c],
                           job_match_count[job], wide_case_count[c], differ));
      end
    end
    tb_note($sformatf("%0d of %0d jobs differ from the specification", failed, wide_cases));
  endtask

  // Rules of the merge and save tests, all in intervals form
  function automatic void wide_gap_rules();
    string long_text;
    int r;
    long_text = "";
    for (int i = 0; i < 64; i++) long_text = $sformatf("%s%c", long_text, 8'("A" + (i * 7 + i / 26) % 26));
    wide_rules = 0;
    r = wide_rule(1, "ab", "cd", 0, 3000, -1, LINK_INTERVAL);
    r = wide_rule(2, "ef", "gh", 500, 4095, -1, LINK_INTERVAL);
    r = wide_rule(3, "ij", "kl", 0, 1024, -1, LINK_INTERVAL);
    r = wide_rule(4, "mn", "op", 0, 1023, -1, LINK_INTERVAL);
    r = wide_rule(5, "qr", long_text, 3065, 4095, -1, LINK_INTERVAL);
    r = wide_rule(6, "st", "uv", 3000, 3100, -1, LINK_INTERVAL);
    r = wide_rule(7, "Ab", "Cd", 20, 2000, 3, LINK_INTERVAL);
    r = wide_rule(8, "Ij", "Kl", 500, 4095, 3, LINK_INTERVAL);
    r = wide_rule(9, "Mn", "Op", 20, 200, 3, LINK_INTERVAL);
    r = wide_rule(10, "wz", long_text, 0, 4095, -1, LINK_INTERVAL);
  endfunction

  task automatic wide_start(input bit [31:0] key);
    tb_cycle_limit = 1000000;
    tb_memory_stress();
    tb_init(2, 6);
    wide_cases = 0;
    wide_expects = 0;
    wide_rs = wide_ruleset(key);
    tb_load(0, wide_rs);
  endtask

  // Ends of one link whose allowed starts overlap, abut or lie apart
  task automatic test_wide_merge();
    int flow;
    string long_text;
    wide_gap_rules();
    long_text = wide_text[9];
    wide_start(32'h71DE_0001);
    flow = 3100;

    tb_note("gap 0 to 3,000: six ends 1,500 apart, then 'cd' between them and after the last");
    wide_begin(0, 11000, "x");
    wide_ends(0, 100, 1500, 6);
    wide_put("cd", 2301);
    wide_put("cd", 7601);
    wide_put("cd", 9101);
    wide_put("cd", 10601);
    wide_flow(flow++, "gap 0 to 3,000, six ends 1,500 apart, 'cd' at gaps 0 and 3,000 after the last");
    wide_begin(0, 11000, "x");
    wide_ends(0, 100, 1500, 6);
    wide_put("cd", 50);
    wide_put("cd", 10602);
    wide_flow(flow++, "gap 0 to 3,000, six ends 1,500 apart, 'cd' before them and at gap 3,001 after the last");

    tb_note("gap 0 to 3,000: five ends 3,001 apart, which abut, and 3,002 apart");
    wide_begin(0, 16000, "x");
    wide_ends(0, 100, 3001, 5);
    wide_put("cd", 15105);
    wide_flow(flow++, "gap 0 to 3,000, five ends 3,001 apart, 'cd' at gap 3,000 after the last");
    wide_begin(0, 16000, "x");
    wide_ends(0, 100, 3002, 5);
    wide_put("cd", 15109);
    wide_put("cd", 5000);
    wide_flow(flow++, "gap 0 to 3,000, five ends 3,002 apart, 'cd' at gap 3,000 after the last");

    tb_note("gap 500 to 4,095: six ends 1,800 apart, four ends 3,596 and 3,597 apart");
    wide_begin(0, 15000, "x");
    wide_ends(1, 1000, 1800, 6);
    wide_put("gh", 1501);
    wide_put("gh", 10501);
    wide_put("gh", 14096);
    wide_flow(flow++, "gap 500 to 4,095, six ends 1,800 apart, 'gh' at gaps 500 and 4,095");
    wide_begin(0, 15000, "x");
    wide_ends(1, 1000, 1800, 6);
    wide_put("gh", 1500);
    wide_put("gh", 14097);
    wide_flow(flow++, "gap 500 to 4,095, six ends 1,800 apart, 'gh' at gaps 499 and 4,096");
    wide_begin(0, 13000, "x");
    wide_ends(1, 1000, 3596, 4);
    wide_put("gh", 5097);
    wide_put("gh", 8693);
    wide_flow(flow++, "gap 500 to 4,095, four ends 3,596 apart, 'gh' where the intervals abut");
    wide_begin(0, 13000, "x");
    wide_ends(1, 1000, 3597, 4);
    wide_put("gh", 5097);
    wide_put("gh", 8694);
    wide_put("gh", 12292);
    wide_flow(flow++, "gap 500 to 4,095, four ends 3,597 apart, 'gh' in the one-byte holes");

    tb_note("gaps 0 to 1,024 and 0 to 1,023: ends half the width apart, abutting and apart");
    wide_begin(0, 8000, "x");
    wide_ends(2, 100, 512, 8);
    wide_put("kl", 400);
    wide_put("kl", 4709);
    wide_flow(flow++, "gap 0 to 1,024, eight ends 512 apart, 'kl' at gap 1,024 after the last");
    wide_begin(0, 8000, "x");
    wide_ends(2, 100, 1025, 6);
    wide_put("kl", 6251);
    wide_flow(flow++, "gap 0 to 1,024, six ends 1,025 apart, 'kl' at gap 1,025 after the last");
    wide_begin(0, 8000, "x");
    wide_ends(2, 100, 1026, 6);
    wide_put("kl", 6255);
    wide_flow(flow++, "gap 0 to 1,024, six ends 1,026 apart, 'kl' at gap 1,024 after the last");
    wide_begin(0, 8000, "x");
    wide_ends(3, 100, 1024, 6);
    wide_put("op", 6244);
    wide_flow(flow++, "gap 0 to 1,023, six ends 1,024 apart, 'op' at gap 1,023 after the last");
    wide_begin(0, 8000, "x");
    wide_ends(3, 100, 1025, 6);
    wide_put("op", 6250);
    wide_flow(flow++, "gap 0 to 1,023, six ends 1,025 apart, 'op' at gap 1,024 after the last");

    // A 64-byte second literal keeps an interval 63 bytes past its last start, so five
    // intervals 1,032 apart are all held at the fifth end
    tb_note("gap 3,065 to 4,095 into a 64-byte literal: ends 1,031 and 1,032 apart");
    wide_begin(0, 8500, "x");
    wide_ends(4, 100, 1031, 5);
    wide_put(long_text, 3200);
    wide_put(long_text, 8320);
    wide_flow(flow++, "gap 3,065 to 4,095, five ends 1,031 apart, the long literal at gaps 3,099 and 4,095");
    wide_begin(0, 8500, "x");
    wide_ends(4, 100, 1032, 4);
    wide_put(long_text, 4197);
    wide_put(long_text, 6262);
    wide_flow(flow++, "gap 3,065 to 4,095, four ends 1,032 apart, the long literal in the first hole and at gap 3,065");
    wide_begin(0, 8500, "x");
    wide_ends(4, 100, 1032, 5);
    wide_put(long_text, 7294);
    wide_flow(flow++, "gap 3,065 to 4,095, five ends 1,032 apart");
    wide_begin(0, 11500, "x");
    wide_ends(9, 100, 1030, 8);
    wide_put(long_text, 1300);
    wide_put(long_text, 11406);
    wide_flow(flow++, "gap 0 to 4,095, eight ends 1,030 apart, the long literal at gaps 169 and 4,095");

    tb_note("gap 3,000 to 3,100: five ends 101 apart, four and five ends 102 apart");
    wide_begin(0, 4000, "x");
    wide_ends(5, 100, 101, 5);
    wide_put("uv", 3101);
    wide_put("uv", 3605);
    wide_flow(flow++, "gap 3,000 to 3,100, five ends 101 apart, 'uv' at gap 3,000 after the first and 3,100 after the last");
    wide_begin(0, 4000, "x");
    wide_ends(5, 100, 102, 4);
    wide_put("uv", 3202);
    wide_put("uv", 3407);
    wide_flow(flow++, "gap 3,000 to 3,100, four ends 102 apart, 'uv' in the first hole and at gap 3,000 after the last");
    wide_begin(0, 4000, "x");
    wide_ends(5, 100, 102, 5);
    wide_put("uv", 3509);
    wide_flow(flow++, "gap 3,000 to 3,100, five ends 102 apart");

    tb_drain(400000, "the merge jobs");
    wide_check();
  endtask

  // Partial matches of wide and gap-minimum links saved at a job's end and completed by
  // the flow's next job
  task automatic test_wide_save();
    int flow;
    string long_text;
    wide_gap_rules();
    long_text = wide_text[9];
    wide_start(32'h75AF_0001);
    flow = 3200;

    tb_note("gap 0 to 3,000: six ends 1,500 apart in job 1, 'cd' and more ends in job 2");
    wide_begin(0, 14000, "x");
    wide_ends(0, 200, 1500, 6);
    wide_ends(0, 9200, 1500, 2);
    wide_put("cd", 8100);
    wide_put("cd", 13701);
    wide_split(flow++, "gap 0 to 3,000, ends 1,500 apart on both sides", 8000);
    wide_begin(0, 11000, "x");
    wide_ends(0, 200, 1500, 6);
    wide_put("cd", 10701);
    wide_put("cd", 10704);
    wide_split(flow++, "gap 0 to 3,000, six ends 1,500 apart, 'cd' at gaps 3,000 and 3,003 after the last", 8000);

    tb_note("gap 500 to 4,095: two ends 3,596 and 3,597 apart in job 1, 'gh' where they abut in job 2");
    wide_begin(0, 12000, "x");
    wide_ends(1, 4000, 3596, 2);
    wide_put("gh", 8097);
    wide_put("gh", 11692);
    wide_split(flow++, "gap 500 to 4,095, ends 3,596 apart", 7700);
    wide_begin(0, 12000, "x");
    wide_ends(1, 4000, 3597, 2);
    wide_put("gh", 8097);
    wide_put("gh", 11692);
    wide_split(flow++, "gap 500 to 4,095, ends 3,597 apart, 'gh' in the hole", 7700);

    tb_note("gap 20 to 2,000 with class 3: clipped before the boundary and after it");
    wide_begin(0, 3000, "x");
    wide_ends(6, 900, 50, 2);
    wide_put(".", 910);
    wide_put("Cd", 1200);
    wide_put(".", 1500);
    wide_put("Cd", 1600);
    wide_ends(6, 1700, 1, 1);
    wide_put("Cd", 1721);
    wide_split(flow++, "gap 20 to 2,000 class 3, '.' 10 bytes after an end in job 1 and in job 2", 1000);
    wide_begin(0, 3000, "x");
    wide_ends(6, 900, 80, 2);
    wide_put(".", 990);
    wide_put("Cd", 1010);
    wide_ends(6, 1100, 1, 1);
    wide_put("Cd", 1120);
    wide_put("Cd", 1122);
    wide_split(flow++, "gap 20 to 2,000 class 3, '.' 10 bytes before the boundary", 1000);

    tb_note("gap 500 to 4,095 with class 3: merged, clipped, and restored");
    wide_begin(0, 13000, "x");
    wide_ends(7, 1000, 1000, 3);
    wide_put(".", 3400);
    wide_ends(7, 3500, 1500, 2);
    wide_put("Kl", 6200);
    wide_put(".", 8000);
    wide_ends(7, 8100, 1, 1);
    wide_put("Kl", 8550);
    wide_put("Kl", 8601);
    wide_put("Kl", 12196);
    wide_split(flow++, "gap 500 to 4,095 class 3, '.' in both jobs", 6000);
    wide_begin(0, 8000, "x");
    wide_ends(7, 1000, 1000, 3);
    wide_ends(7, 5000, 900, 2);
    wide_put(".", 5990);
    wide_put("Kl", 6200);
    wide_ends(7, 6300, 1, 1);
    wide_put("Kl", 6801);
    wide_split(flow++, "gap 500 to 4,095 class 3, '.' 10 bytes before the boundary", 6000);

    tb_note("gap 20 to 200 with class 3: 'Mn.' five times on each side of the boundary");
    wide_begin(0, 400, "x");
    for (int n = 0; n < 10; n++) wide_put("Mn.", 185 + 3 * n);
    wide_put("Mn", 215);
    wide_put("Op", 257);
    wide_spec();
    wide_job(flow, "gap 20 to 200 class 3, five 'Mn.' at the end of job 1", 0, 200, 1);
    wide_job(flow, "gap 20 to 200 class 3, five 'Mn.', 'Mn' and 'Op' in job 2", 200, 100, 0);
    wide_job(flow, "gap 20 to 200 class 3, filler in job 3", 300, 100, 0);
    flow++;

    tb_note("four disjoint intervals saved, and a fifth end in job 2 that abuts or lies apart");
    wide_begin(0, 8500, "x");
    wide_ends(4, 100, 1032, 4);
    wide_ends(4, 4227, 1, 1);
    wide_put(long_text, 7293);
    wide_split(flow++, "gap 3,065 to 4,095, four ends 1,032 apart, a fifth 1,031 after them", 3300);
    wide_begin(0, 8500, "x");
    wide_ends(4, 100, 1032, 4);
    wide_ends(4, 4228, 1, 1);
    wide_split(flow++, "gap 3,065 to 4,095, four ends 1,032 apart, a fifth 1,032 after them", 3300);
    wide_begin(0, 11500, "x");
    wide_ends(9, 100, 1030, 8);
    wide_put(long_text, 11406);
    wide_split(flow++, "gap 0 to 4,095, eight ends 1,030 apart, four in each job", 4000);
    wide_begin(0, 4000, "x");
    wide_ends(5, 100, 102, 4);
    wide_ends(5, 507, 1, 1);
    wide_put("uv", 3101);
    wide_put("uv", 3508);
    wide_split(flow++, "gap 3,000 to 3,100, four ends 102 apart, a fifth 101 after them", 450);
    wide_begin(0, 4000, "x");
    wide_ends(5, 100, 102, 4);
    wide_ends(5, 508, 1, 1);
    wide_split(flow++, "gap 3,000 to 3,100, four ends 102 apart, a fifth 102 after them", 450);

    tb_drain(400000, "the save jobs");
    wide_check();
  endtask

  // Offset, depth and within anchors at their limits, below and above 65,535
  task automatic test_anchor_limits();
    int flow;
    int depth_only;
    int within_only;
    int within_low;
    int within_high;
    int past_top;
    int top;
    int offset_top;
    int offset_only;
    int one_byte;
    int depth_one;
    int within_top;
    int second_anchored;
    int wide_anchored_pair;
    tb_note("one-component rules anchored by depth, within, both, and offset alone");
    wide_rules = 0;
    depth_only = wide_rule(21, "Kd1q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(depth_only, 0, 0, 300, 0);
    within_only = wide_rule(22, "Kw2q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(within_only, 0, 0, 0, 700);
    within_low = wide_rule(23, "Kb3q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(within_low, 0, 1000, 500, 1400);
    within_high = wide_rule(24, "Ka4q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(within_high, 0, 2000, 300, 2600);
    past_top = wide_rule(25, "Kh5q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(past_top, 0, 60000, 10000, 0);
    top = wide_rule(26, "Km6q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(top, 0, 65535, 65535, 0);
    offset_top = wide_rule(27, "Ko7q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(offset_top, 0, 65535, 0, 0);
    offset_only = wide_rule(28, "Kn8q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(offset_only, 0, 3000, 0, 0);
    one_byte = wide_rule(29, "#", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(one_byte, 0, 4000, 1, 0);
    depth_one = wide_rule(30, "Kx9q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(depth_one, 0, 5000, 1, 0);
    within_top = wide_rule(31, "Kz0q", "", 0, 0, -1, LINK_AUTO);
    wide_anchor(within_top, 0, 60000, 10000, 65535);
    second_anchored = wide_rule(32, "Ra", "Rb", 0, 100, -1, LINK_AUTO);
    wide_anchor(second_anchored, 0, 0, 0, 8000);
    wide_anchor(second_anchored, 1, 7950, 150, 0);
    wide_anchored_pair = wide_rule(33, "Rc", "Rd", 10, 4095, -1, LINK_INTERVAL);
    wide_anchor(wide_anchored_pair, 0, 15901, 0, 0);
    wide_anchor(wide_anchored_pair, 1, 0, 0, 20000);
    wide_start(32'hA7C8_0001);
    flow = 3300;

    tb_note("each literal alone at its first start and last end, and one byte past each");
    wide_place(flow++, depth_only, 296);
    wide_place(flow++, depth_only, 297);
    wide_place(flow++, within_only, 696);
    wide_place(flow++, within_only, 697);
    wide_place(flow++, within_low, 999);
    wide_place(flow++, within_low, 1000);
    wide_place(flow++, within_low, 1396);
    wide_place(flow++, within_low, 1397);
    wide_place(flow++, within_low, 1496);
    wide_place(flow++, within_high, 1999);
    wide_place(flow++, within_high, 2000);
    wide_place(flow++, within_high, 2296);
    wide_place(flow++, within_high, 2297);
    wide_place(flow++, within_high, 2596);
    wide_place(flow++, past_top, 59999);
    wide_place(flow++, past_top, 60000);
    wide_place(flow++, past_top, 69996);
    wide_place(flow++, past_top, 69997);
    wide_place(flow++, top, 65534);
    wide_place(flow++, top, 65535);
    wide_place(flow++, top, 100000);
    wide_place(flow++, top, 131066);
    wide_place(flow++, top, 131067);
    wide_place(flow++, offset_top, 65534);
    wide_place(flow++, offset_top, 65535);
    wide_place(flow++, offset_top, 200000);
    wide_place(flow++, offset_only, 2999);
    wide_place(flow++, offset_only, 3000);
    wide_place(flow++, offset_only, 70000);
    wide_place(flow++, one_byte, 3999);
    wide_place(flow++, one_byte, 4000);
    wide_place(flow++, one_byte, 4001);
    wide_place(flow++, depth_one, 4999);
    wide_place(flow++, depth_one, 5000);
    wide_place(flow++, within_top, 59999);
    wide_place(flow++, within_top, 60000);
    wide_place(flow++, within_top, 65531);
    wide_place(flow++, within_top, 65532);
    wide_place(flow++, within_top, 69996);

    // Offsets whose low 16 or 17 bits fall inside the limits
    tb_note("each literal at offsets whose low 16 or 17 bits lie inside its limits");
    wide_place(flow++, depth_only, 65546);
    wide_place(flow++, within_only, 65636);
    wide_place(flow++, within_low, 66636);
    wide_place(flow++, within_high, 133072);
    wide_place(flow++, past_top, 196072);
    wide_place(flow++, top, 196612);
    wide_place(flow++, top, 332144);
    wide_place(flow++, offset_top, 131082);
    wide_place(flow++, within_top, 126072);

    tb_note("'Ra' within 8,000, then 'Rb' from 7,950 with depth 150, across a boundary at 8,000");
    wide_begin(7900, 300, ".");
    wide_put("Ra", 7998);
    wide_put("Rb", 8050);
    wide_split(flow++, "'Ra' ends at 7,999, 'Rb' at 8,050", 8000);
    wide_begin(7900, 300, ".");
    wide_put("Ra", 7999);
    wide_put("Rb", 8050);
    wide_split(flow++, "'Ra' ends at 8,000, 'Rb' at 8,050", 8000);
    wide_begin(7900, 300, ".");
    wide_put("Ra", 7947);
    wide_put("Rb", 7949);
    wide_split(flow++, "'Ra' ends at 7,948, 'Rb' at 7,949", 8000);
    wide_begin(7900, 300, ".");
    wide_put("Ra", 7947);
    wide_put("Rb", 7950);
    wide_split(flow++, "'Ra' ends at 7,948, 'Rb' at 7,950", 8000);
    wide_begin(7900, 300, ".");
    wide_put("Ra", 7998);
    wide_put("Rb", 8098);
    wide_split(flow++, "'Ra' ends at 7,999, 'Rb' ends at 8,099", 8000);
    wide_begin(7900, 300, ".");
    wide_put("Ra", 7998);
    wide_put("Rb", 8099);
    wide_split(flow++, "'Ra' ends at 7,999, 'Rb' ends at 8,100", 8000);

    tb_note("'Rc' from 15,901, then 'Rd' within 20,000 at gap 10 to 4,095, across a boundary at 16,000");
    wide_begin(15800, 4300, ".");
    wide_put("Rc", 15901);
    wide_put("Rd", 19998);
    wide_split(flow++, "'Rc' at 15,901, 'Rd' ends at 19,999, gap 4,095", 16000);
    wide_begin(15800, 4300, ".");
    wide_put("Rc", 15902);
    wide_put("Rd", 19999);
    wide_split(flow++, "'Rc' at 15,902, 'Rd' ends at 20,000, gap 4,095", 16000);
    wide_begin(15800, 4300, ".");
    wide_put("Rc", 15900);
    wide_put("Rd", 19997);
    wide_split(flow++, "'Rc' at 15,900, 'Rd' ends at 19,998, gap 4,095", 16000);
    wide_begin(15800, 4300, ".");
    wide_put("Rc", 15901);
    wide_put("Rd", 19999);
    wide_split(flow++, "'Rc' at 15,901, 'Rd' ends at 20,000, gap 4,096", 16000);
    tb_drain(400000, "the jobs of one literal");

    // Cut the flow where a literal or a pair crosses the boundary
    tb_note("one flow from stream offset 0 to 70,100 in five jobs");
    wide_begin(0, 70100, ".");
    wide_put("Kd1q", 296);
    wide_put("Kw2q", 697);
    wide_put("Kb3q", 1396);
    wide_put("Ka4q", 2297);
    wide_put("Kn8q", 2999);
    wide_put("#", 4000);
    wide_put("Kx9q", 5000);
    wide_put("Ra", 7998);
    wide_put("Rb", 8050);
    wide_put("Rc", 15901);
    wide_put("Rd", 19998);
    wide_put("Kh5q", 59999);
    wide_put("Kz0q", 65531);
    wide_put("Km6q", 65535);
    wide_put("Ko7q", 65540);
    wide_put("Kn8q", 66000);
    wide_put("Kh5q", 69996);
    wide_spec();
    wide_job(flow, "stream 0 to 7,999", 0, 8000, 1);
    wide_job(flow, "stream 8,000 to 15,999", 8000, 8000, 0);
    wide_job(flow, "stream 16,000 to 39,999", 16000, 24000, 0);
    wide_job(flow, "stream 40,000 to 65,535", 40000, 25536, 0);
    wide_job(flow, "stream 65,536 to 70,099", 65536, 4564, 0);
    tb_drain(400000, "the jobs of the long flow");
    wide_check();
  endtask
