// Interval runs and held tracker entries

  localparam int RUNS_WRAP_LEN = 16388;

  byte unsigned runs_bytes [RUNS_WRAP_LEN];
  int           runs_adjacent_counts [3] = '{5, 12, 40};
  string        runs_trim_heads [2] = '{"ababab.", "abxxxx."};

  // Fill the payload with one byte
  function automatic void runs_fill(input int len, input byte unsigned fill);
    tb_payload_len = len;
    for (int i = 0; i < len; i++) tb_payload[i] = fill;
  endfunction

  // Make bytes first to first+len-1 of runs_bytes the payload
  function automatic void runs_take(input int first, input int len);
    tb_payload_len = len;
    for (int i = 0; i < len; i++) tb_payload[i] = runs_bytes[first + i];
  endfunction

  // Load 'ab' then 'cd' in intervals form, with letters in every class and '.' in none
  task automatic runs_load_abcd(input int slot, input bit [31:0] key, input int gap_min, input int gap_max);
    ppk_ruleset rs;
    rs = new(key);
    track_letter_classes(rs);
    tb_rule2(rs, 1, LIT_EXACT, "ab", LIT_EXACT, "cd", gap_min, gap_max, LINK_INTERVAL, 3);
    tb_load(slot, rs);
  endtask

  // Check a completed job's status, match count and first record
  function automatic void runs_expect(input string what, input int job, input logic [15:0] status,
                                      input int count, input int rule, input int end_offset);
    logic [63:0] record;
    record = u_mem.read64(job_result_addr[job]);
    if (job_match_count[job] > 0)
      tb_note($sformatf("%s: status 0x%04h, %0d matches, first record rule %0d at %0d", what, job_status[job],
                        job_match_count[job], record[47:32], record[31:0]));
    else
      tb_note($sformatf("%s: status 0x%04h, no match", what, job_status[job]));
    if (job_status[job] != status || job_match_count[job] != 32'(count))
      tb_error($sformatf("%s: status 0x%04h with %0d matches, expected 0x%04h with %0d", what, job_status[job],
                         job_match_count[job], status, count));
    else if (count > 0 && record != {16'h0, 16'(rule), 32'(end_offset)})
      tb_error($sformatf("%s: first record rule %0d at %0d, expected rule %0d at %0d", what, record[47:32],
                         record[31:0], rule, end_offset));
  endfunction

  // Check a completed job's status alone, for a job whose match list is not defined
  function automatic void runs_expect_flags(input string what, input int job, input logic [15:0] status);
    tb_note($sformatf("%s: status 0x%04h with %0d matches", what, job_status[job], job_match_count[job]));
    if (job_status[job] != status)
      tb_error($sformatf("%s: status 0x%04h, expected 0x%04h", what, job_status[job], status));
  endfunction

  // Ends of 'ab' at 140 (when with_first), 150 and 160 each with '.' after it, an open end
  // at 188, and the second literal at 199, whose 'ab' ends at 200 and whose '.' is at 202
  function automatic void runs_cap_payload(input bit with_first);
    runs_fill(280, "x");
    if (with_first) tb_plant("ab.", 139);
    tb_plant("ab.", 149);
    tb_plant("ab.", 159);
    tb_plant("ab", 187);
    tb_plant("abx.", 199);
    for (int i = 203; i < 259; i++) tb_payload[i] = "y";
  endfunction

  // Saved entry count and loss bit of a flow's context after a FLUSH
  task automatic runs_saved(input string what, input int flow, input int entries, input bit loss);
    bit valid;
    bit loss_valid;
    int slot;
    int epoch;
    int saved;
    int tail_count;
    logic [31:0] generation;
    logic [31:0] next_offset;
    logic [31:0] loss_offset;
    logic [31:0] flow_id;
    rows_flush(what);
    rows_header(flow, valid, loss_valid, slot, epoch, saved, generation, next_offset, loss_offset, flow_id,
                tail_count);
    tb_note($sformatf("%s: context valid %0d, %0d entries saved, loss %0d", what, valid, saved, loss_valid));
    if (!valid || saved != entries || loss_valid != loss)
      tb_error($sformatf("%s: context valid %0d with %0d entries and loss %0d, expected valid with %0d and loss %0d",
                         what, valid, saved, loss_valid, entries, loss));
  endtask

  // 'ab' every spacing bytes from start to 16,000 and 'cd' at 16,386, in one job or cut in
  // two. From 'ab' at 0 the merged run's first end lies more than 2^14 positions before 'cd'.
  task automatic runs_wrap_case(input int slot, input int flow, input int start, input int spacing,
                                input int gap_max, input int split);
    string what;
    int first;
    int second;
    for (int i = 0; i < RUNS_WRAP_LEN; i++) runs_bytes[i] = "x";
    for (int position = start; position <= 16000; position += spacing) begin
      runs_bytes[position] = "a";
      runs_bytes[position + 1] = "b";
    end
    runs_bytes[16386] = "c";
    runs_bytes[16387] = "d";
    what = $sformatf("'ab' every %0d from %0d, gap 10 to %0d", spacing, start, gap_max);

    if (split == 0) begin
      runs_take(0, RUNS_WRAP_LEN);
      tb_submit(0, 32'(flow), slot, tb_slot_epoch[slot], 3, 32'd0, 16, first);
      tb_drain(200000, what);
      runs_expect({what, ", one job"}, first, 16'h0, 1, 1, 16387);
      return;
    end

    runs_take(0, split);
    tb_submit(0, 32'(flow), slot, tb_slot_epoch[slot], 1, 32'd0, 16, first);
    runs_take(split, RUNS_WRAP_LEN - split);
    tb_submit(0, 32'(flow), slot, tb_slot_epoch[slot], 2, 32'(split), 16, second);
    tb_drain(200000, what);
    runs_expect($sformatf("%s, job to %0d", what, split - 1), first, 16'h0, 0, 0, 0);
    runs_expect($sformatf("%s, job from %0d", what, split), second, 16'h0, 1, 1, 16387);
  endtask

  // A run of ends closer than its gap width for more than 2^14 positions
  task automatic test_run_wrap();
    tb_cycle_limit = 600000;
    tb_memory_stress();
    tb_init(2, 5);

    tb_note("'ab' then 'cd', gap 10 to 1,000: 'ab' every 400 from 0, 'cd' at 16,386");
    runs_load_abcd(0, 32'h2A11_0001, 10, 1000);
    runs_wrap_case(0, 3100, 0, 400, 1000, 0);

    tb_note("the same from 400, so the run spans less than 2^14 positions");
    runs_wrap_case(0, 3103, 400, 400, 1000, 0);

    tb_note("the same bytes from 0 in two jobs of one flow, cut at 8,200, so the run is saved and restored");
    runs_wrap_case(0, 3101, 0, 400, 1000, 8200);

    tb_note("'ab' then 'cd', gap 10 to 4,010: 'ab' every 4,000 from 0, 'cd' at 16,386");
    runs_load_abcd(1, 32'h2A11_0002, 10, 4010);
    runs_wrap_case(1, 3102, 0, 4000, 4010, 0);
  endtask

  // Intervals that abut are one interval, also when the byte at each end fails the class
  task automatic test_run_adjacent();
    ppk_ruleset rs;
    string text;
    int job;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);
    rs = new(32'h2A11_0003);
    track_letter_classes(rs);
    tb_rule2(rs, 1, LIT_EXACT, "a.", LIT_EXACT, "cd", 0, 200, LINK_INTERVAL, 3);
    tb_load(0, rs);

    // Each end e allows starts e+1 and e+2 alone, and the last one e+1 to e+201
    foreach (runs_adjacent_counts[i]) begin
      text = "";
      for (int n = 0; n < runs_adjacent_counts[i]; n++) text = {text, "a."};
      text = {text, "xxcd"};
      tb_note($sformatf("'a.' then 'cd', gap 0 to 200: 'a.' %0d times, 'xxcd'", runs_adjacent_counts[i]));
      tb_set_payload(text);
      tb_submit(0, 32'(3110 + i), 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
      tb_drain(20000, "the job");
      runs_expect($sformatf("'a.' %0d times", runs_adjacent_counts[i]), job, 16'h0, 1, 1, text.len() - 1);
    end
  endtask

  // Four runs still count when the newest one's failing byte lies after the new end
  task automatic test_run_cap_after();
    ppk_ruleset rs;
    string tail;
    int job;
    int control;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);

    // Second literal of 60 bytes, so the horizon is 70
    tail = "abx.";
    for (int i = 0; i < 56; i++) tail = {tail, "y"};
    rs = new(32'h2A11_0004);
    track_letter_classes(rs);
    tb_rule2(rs, 1, LIT_EXACT, "ab", LIT_EXACT, tail, 0, 10, LINK_INTERVAL, 3);
    tb_load(0, rs);

    runs_cap_payload(1);
    tb_note("ends at 140, 150, 160 (each capped), 188 and 200, failing byte at 202, second literal at 199");
    tb_submit(0, 32'd3120, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    runs_cap_payload(0);
    tb_note("the same without the end at 140");
    tb_submit(0, 32'd3121, 0, tb_slot_epoch[0], 3, 32'd0, 16, control);
    tb_drain(20000, "the two jobs");

    // At the end at 200 the runs of 140, 150, 160 and 188 all still count, because the
    // failing byte at 202 lies after the new end (interface specification, Match semantics).
    // The new end's run is a fifth, so OVERFLOW is required, and the flagged job's match
    // list is not defined. The match from 188 (start 199) is required without the end at 140.
    runs_expect_flags("five intervals at the end at 200", job, 16'h0080);
    runs_expect("four intervals at the end at 200", control, 16'h0, 1, 1, 258);
  endtask

  // A run's ends clipped to nothing hold no start, so the run's age is taken from the
  // newest end that still allows one
  task automatic test_run_trim();
    string text;
    int job;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);
    runs_load_abcd(0, 32'h2A11_0005, 4, 56);

    // Ends 1, 3 and 5 form one run whose '.' at 6 leaves end 1 alone with start 6. At the
    // end at 62 that run lies 61 positions back, past the horizon of 58, and three capped
    // runs and the new one make four. The second job has end 1 alone.
    foreach (runs_trim_heads[i]) begin
      text = runs_trim_heads[i];
      for (int n = 0; n < 3; n++) text = {text, "abxxxxxx."};
      for (int n = 0; n < 27; n++) text = {text, "x"};
      text = {text, "abxxxxcd"};
      tb_note($sformatf("'ab' then 'cd', gap 4 to 56: '%s', three 'abxxxxxx.', 27 'x' and 'abxxxxcd'",
                        runs_trim_heads[i]));
      tb_set_payload(text);
      tb_submit(0, 32'(3130 + i), 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
      tb_drain(20000, "the job");
      runs_expect($sformatf("run of '%s' at 62", runs_trim_heads[i]), job, 16'h0, 1, 1, 68);
    end
  endtask

  // One-byte literal rules 'A' to 'L', eight to a letter in the full build and two in the
  // reduced build, each then 'w' and its number within 10 to 200 letters
  task automatic runs_load_letters(input int per_letter, input int letters);
    ppk_ruleset rs;
    rs = new(32'h2A11_0006);
    track_letter_classes(rs);
    for (int r = 0; r < per_letter * letters; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, $sformatf("%c", 8'("A" + r / per_letter)), LIT_EXACT, $sformatf("w%0d", r), 10,
               200, LINK_INTERVAL, 3);
    tb_load(0, rs);
  endtask

  // The same letters into slot 1, each then 'w' and its number within 0 to 3 letters in
  // bitmap form
  task automatic runs_load_bitmap_letters(input int per_letter, input int letters);
    ppk_ruleset rs;
    rs = new(32'h2A11_0007);
    for (int r = 0; r < per_letter * letters; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, $sformatf("%c", 8'("A" + r / per_letter)), LIT_EXACT, $sformatf("w%0d", r), 0, 3,
               LINK_BITMAP, -1);
    tb_load(1, rs);
  endtask

  // Entries emptied by a failing byte are held, and count toward the job's table share
  task automatic test_held_empty_table();
    string first;
    string second;
    string text;
    int letters;
    int per_letter;
    int job;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);

    // Two groups of 48 entries against 94 in the full build, 8 against 15 in the reduced build
    letters = (LANES > 1) ? 6 : 4;
    per_letter = (LANES > 1) ? 8 : 2;
    runs_load_letters(per_letter, 2 * letters);
    first = "";
    second = "";
    for (int n = 0; n < letters; n++) begin
      first = {first, $sformatf("%c", 8'("A" + n))};
      second = {second, $sformatf("%c", 8'("A" + letters + n))};
    end

    // The '.' clips the first group's allowed starts to nothing, but an entry emptied so is
    // still in use until the tracker is more than 71 positions past the failing byte
    // (interface specification, Match semantics), so the second group needs more than the
    // job's share and OVERFLOW is required
    text = {first, ".", second};
    tb_note($sformatf("%0d entries emptied by '.', then %0d more ends at once: %s", letters * per_letter,
                      letters * per_letter, text));
    tb_set_payload(text);
    tb_submit(0, 32'd3150, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    tb_drain(20000, "the job");
    runs_expect_flags("second group beside the held first group", job, 16'h0080);

    // First new end 76 positions after the '.'. The tracker's last applied position is
    // not tied to a new end, and it can trail it by the three other positions of a lane
    // word, so the second group starts four positions past the 72 at which the first group
    // is no longer in use.
    text = {first, "."};
    for (int i = 0; i < 75; i++) text = {text, "x"};
    text = {text, second};
    tb_note($sformatf("the same with the second group 76 positions after the '.': %s ... %s", first, second));
    tb_set_payload(text);
    tb_submit(0, 32'd3151, 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
    tb_drain(20000, "the job");
    runs_expect("second group after the first is freed", job, 16'h0, 0, 0, 0);

    // A bitmap entry is freed by its horizon too. With the next literal within 0 to 3
    // letters (horizon 5 to 6) the first group is free once the tracker is 14 positions past
    // it, so a second group 40 letters later is clean.
    runs_load_bitmap_letters(per_letter, 2 * letters);
    text = {first};
    for (int i = 0; i < 40; i++) text = {text, "x"};
    text = {text, second};
    tb_note($sformatf("bitmap links of horizon 5 to 6, the second group 40 letters after the first: %s", text));
    tb_set_payload(text);
    tb_submit(0, 32'd3152, 1, tb_slot_epoch[1], 3, 32'd0, 16, job);
    tb_drain(20000, "the job");
    runs_expect("second group after the bitmap entries pass their horizon", job, 16'h0, 0, 0, 0);
  endtask

  // Entries emptied by a failing byte are left out of the save
  task automatic test_held_empty_save();
    ppk_ruleset rs;
    string text;
    int text_len;
    int rules;
    int job;
    tb_cycle_limit = 300000;
    tb_memory_stress();
    tb_init(2, 5);

    // One entry more than a save keeps, 25 in the full build and 11 in the reduced build
    rules = TRACK_SAVE_LIMIT + 1;
    rs = new(32'h2A11_0007);
    track_letter_classes(rs);
    text = "";
    for (int r = 0; r < rules; r++) begin
      tb_rule2(rs, r + 1, LIT_EXACT, $sformatf("%cq", 8'("A" + r)), LIT_EXACT, $sformatf("z%c", 8'("a" + r)), 60, 200,
               LINK_INTERVAL, 3);
      text = {text, $sformatf("%cq", 8'("A" + r))};
    end
    tb_load(0, rs);

    // The '.' as the job's last byte empties every entry, so no component of the next job can
    // use one (interface specification, Flow contexts) and none is saved
    tb_note($sformatf("%0d ends of 'Aq' onwards, all clipped to nothing by '.' as the last byte", rules));
    tb_set_payload({text, "."});
    tb_submit(0, 32'd3160, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "the job");
    runs_expect_flags("emptied entries at the save", job, 16'h0);
    runs_saved("emptied entries at the save", 3160, 0, 0);
    tb_set_payload("xxxx");
    tb_submit(0, 32'd3160, 0, tb_slot_epoch[0], 2, 32'(2 * rules + 1), 16, job);
    tb_drain(20000, "the next job");
    runs_expect("the flow's next job", job, 16'h0, 0, 0, 0);

    // The same with the '.' 63 bytes before the last byte, where the scan already leaves every
    // entry out
    text = {text, "."};
    for (int i = 0; i < 63; i++) text = {text, "x"};
    tb_note($sformatf("the same with 63 'x' after the '.'"));
    tb_set_payload(text);
    tb_submit(0, 32'd3161, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "the job");
    runs_expect("emptied entries 63 bytes before the save", job, 16'h0, 0, 0, 0);
    runs_saved("emptied entries 63 bytes before the save", 3161, 0, 0);
    tb_set_payload("xxxx");
    text_len = text.len();
    tb_submit(0, 32'd3161, 0, tb_slot_epoch[0], 2, 32'(text_len), 16, job);
    tb_drain(20000, "the next job");
    runs_expect("the flow's next job", job, 16'h0, 0, 0, 0);
  endtask
