// Interval counting tests

  int count_failures = 0;

  // Build a next literal of len bytes from its first two letters
  function automatic string count_tail(input string head, input int len);
    string text;
    text = head;
    while (text.len() < len) text = {text, "y"};
    return text;
  endfunction

  // Load rules 'ab' then one next literal through one link, letters in every class and '.' in none
  task automatic count_load(input int slot, input bit [31:0] key, input int rules, input int tail_len,
                            input int gap_min, input int gap_max, input ppk_link_form_e form,
                            input ppk_lit_kind_e tail_kind);
    ppk_ruleset rs;
    if (tb_slot_state[slot] == SLOT_ACTIVE) begin
      tb_retire(slot);
      tb_wait_slot(slot, SLOT_FREE, 200000, $sformatf("slot %0d free", slot));
    end
    rs = new(key);
    track_letter_classes(rs);
    for (int r = 0; r < rules; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, "ab", tail_kind, count_tail("cd", tail_len), gap_min, gap_max, form, 3);
    tb_load(slot, rs);
  endtask

  // Check a job's status, and on a clean job its match count against the reference's
  function automatic void count_check(input string what, input int job, input logic [15:0] status);
    ppk_ref_job_result expected_result;
    int reference;
    string also;

    // Take the handle first, since Icarus cannot call a method through an array element
    expected_result = job_expected[job];
    reference = -1;
    if (expected_result != null) reference = expected_result.num_matches();
    tb_note($sformatf("%s: status 0x%04h with %0d matches, reference %0d, expected status 0x%04h", what,
                      job_status[job], job_match_count[job], reference, status));
    also = "";
    if (status == 16'h0) also = $sformatf(" with the reference's %0d", reference);
    if (job_status[job] != status || (status == 16'h0 && job_match_count[job] != 32'(reference))) begin
      tb_error($sformatf("%s: status 0x%04h with %0d matches, expected 0x%04h%s", what, job_status[job],
                         job_match_count[job], status, also));
      count_failures++;
    end
  endfunction

  // Place runs capped at 141, 151 and 161, an open run at 188, a new end, and the next literal
  // 3 bytes after it. At gap 0 to 10 into a 60-byte literal, the run of 140 counts at the new
  // end while the new end is less than 60 positions after 141.
  function automatic void count_cap_payload(input int new_end);
    runs_fill(new_end + 80, "x");
    tb_plant("ab.", 139);
    tb_plant("ab.", 149);
    tb_plant("ab.", 159);
    tb_plant("ab", 187);
    tb_plant("ab", new_end - 1);
    tb_plant(count_tail("cd", 60), new_end + 4);
  endfunction

  // A run whose latest start is its cap, 59 and 60 positions before the new end, for one rule
  // and for four rules whose entries are written by one group
  task automatic test_count_cap_reach();
    int job;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);
    for (int rules = 1; rules <= 4; rules += 3) begin
      count_load(0, 32'h9B0B_0001 + 32'(rules), rules, 60, 0, 10, LINK_INTERVAL, LIT_EXACT);
      for (int new_end = 200; new_end <= 201; new_end++) begin
        count_cap_payload(new_end);
        tb_note($sformatf("%0d rules, capped runs at 140, 150, 160, open run at 188, new end at %0d", rules, new_end));
        tb_submit(0, 32'(9100 + 2 * rules + new_end), 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
        tb_drain(20000, "the job");
        count_check($sformatf("%0d rules, new end %0d, cap 141 %0d before it", rules, new_end, new_end - 141), job,
                    (new_end == 200) ? 16'h0080 : 16'h0);
      end
    end
    tb_note($sformatf("%0d probe failures", count_failures));
  endtask

  // Run a counter end clipped to starts 4 to 6 by the '.' at 6, and a second end after the
  // '.'. The first end counts while a next literal that starts at 6 can end at or after the
  // second end, so the second end sets RETRIGGER.
  task automatic count_counter_case(input int slot, input int longest, input int after, input int flow,
                                    input logic [15:0] status, input string what);
    int job;
    int second;
    second = 6 + after;
    runs_fill(second + 60, "x");
    tb_plant("ab", 0);
    tb_plant(".", 6);
    tb_plant("ab", second - 1);
    tb_plant(count_tail("cd", longest), second + 5);
    tb_note($sformatf("%s: counter end at 1, '.' at 6, second end at %0d", what, second));
    tb_submit(0, 32'(flow), slot, tb_slot_epoch[slot], 3, 32'd0, 16, job);
    tb_drain(20000, "the job");
    count_check($sformatf("%s, second end %0d after the '.'", what, after), job, status);
  endtask

  task automatic test_count_counter();
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);

    // Take an exact next literal of 4 bytes, gap 2 to 30
    count_load(0, 32'h9B0B_0030, 1, 4, 2, 30, LINK_COUNTER, LIT_EXACT);
    for (int after = 2; after <= 5; after++)
      count_counter_case(0, 4, after, 9140 + after, (after <= 3) ? (16'd1 << ST_RETRIGGER) : 16'h0,
                         "exact 'cdyy'");

    // Take an approximate one, whose longest match is 5 bytes
    count_load(1, 32'h9B0B_0031, 1, 4, 2, 30, LINK_COUNTER, LIT_APPROX);
    for (int after = 3; after <= 5; after++)
      count_counter_case(1, 4, after, 9150 + after, (after <= 4) ? (16'd1 << ST_RETRIGGER) : 16'h0,
                         "approximate 'cdyy'");
    tb_note($sformatf("%0d probe failures", count_failures));
  endtask

  // Ends two apart are written by groups in consecutive cycles, so the second takes the first
  // one's write and its marks. At gap 0 to 0 into a 60-byte literal, the oldest run counts at
  // the first of them and, 61 positions back, no longer at the second.
  task automatic test_count_forward();
    int job;
    int first;
    int last_end;
    tb_cycle_limit = 200000;
    tb_memory_stress();
    tb_init(2, 5);
    count_load(0, 32'h9B0B_0050, 1, 60, 0, 0, LINK_INTERVAL, LIT_EXACT);
    first = 100;
    for (int age = 60; age <= 61; age++) begin
      last_end = first + age;
      runs_fill(last_end + 80, "x");
      tb_plant("ab", first - 1);
      tb_plant("ab", first + 9);
      tb_plant("ab", first + 19);
      tb_plant("abab", last_end - 3);
      tb_plant(count_tail("cd", 60), last_end + 1);
      tb_note($sformatf("open runs at %0d, %0d, %0d, then ends at %0d and %0d", first, first + 10, first + 20,
                        last_end - 2, last_end));
      tb_submit(0, 32'(9180 + age), 0, tb_slot_epoch[0], 3, 32'd0, 16, job);
      tb_drain(20000, "the job");
      count_check($sformatf("oldest run %0d before the last end", age), job, (age == 60) ? 16'h0080 : 16'h0);
    end
    tb_note($sformatf("%0d probe failures", count_failures));
  endtask

  localparam int PROBE_STREAM = 12000;
  localparam int PROBE_FLOWS = 12;

  byte unsigned count_stream [PROBE_STREAM];
  int           count_next_fail [PROBE_STREAM + 1];
  int           count_stream_len;
  int           count_job_ids [PROBE_FLOWS][3];
  int           count_job_first [PROBE_FLOWS][3];
  int           count_job_count [PROBE_FLOWS];
  logic [15:0]  count_job_status [PROBE_FLOWS][3];
  string        count_job_what [PROBE_FLOWS];
  logic [15:0]  count_flag_at [PROBE_STREAM];

  // Find an end of 'ab'
  function automatic bit count_is_end(input int position);
    return position >= 1 && count_stream[position-1] == "a" && count_stream[position] == "b";
  endfunction

  // Find the latest allowed start of the end at e, as the failing bytes up to upto clip it
  function automatic int count_top(input int e, input int upto, input int gap_max);
    int fail;
    fail = count_next_fail[e + 1];
    return (fail <= upto && fail < e + 1 + gap_max) ? fail : e + 1 + gap_max;
  endfunction

  // Count the intervals that count at the new end, its own included. Starts that no longer
  // count can neither join nor split the ones that do, so only ends within the horizon are read.
  function automatic int count_count(input int new_end, input int gap_min, input int gap_max, input int longest);
    int count;
    int lo;
    int hi;
    int top;
    bit open;
    int oldest;
    count = 0;
    open = 0;
    top = 0;
    oldest = new_end - gap_max - longest;
    if (oldest < 1) oldest = 1;
    for (int e = oldest; e < new_end; e++) begin
      if (!count_is_end(e)) continue;
      lo = e + 1 + gap_min;
      hi = count_top(e, new_end, gap_max);
      if (lo > hi || hi <= new_end - longest) continue;
      if (open && lo <= top + 1) begin
        if (hi > top) top = hi;
      end else begin
        if (open) count++;
        open = 1;
        top = hi;
      end
    end
    lo = new_end + 1 + gap_min;
    if (!(open && lo <= top + 1) && open) count++;
    return count + 1;
  endfunction

  // Mark the flag of one rule at every end of the stream where the specification sets it
  function automatic void count_flags(input int gap_min, input int gap_max, input int longest, input bit counter);
    int kept;
    int lo;
    int hi;
    kept = -1;
    for (int e = 1; e < count_stream_len; e++) begin
      if (!count_is_end(e)) continue;
      if (counter) begin
        if (kept >= 0) begin
          lo = kept + 1 + gap_min;
          hi = count_top(kept, e, gap_max);
          if (lo <= hi && hi > e - longest) count_flag_at[e] |= 16'd1 << ST_RETRIGGER;
          else kept = e;
        end else kept = e;
      end else if (count_count(e, gap_min, gap_max, longest) >= 5) count_flag_at[e] |= 16'd1 << ST_OVERFLOW;
    end
  endfunction

  // Run random rulesets of one or two links from 'ab' on streams of ends, failing bytes and
  // next literals, in one to three jobs of a flow, and check each job until the first flag
  task automatic count_random(input int configs, input bit wide);
    ppk_ruleset rs;
    ppk_ref_job_result expected_result;
    int rules;
    int gap_min [2];
    int gap_max [2];
    int longest [2];
    bit counter [2];
    bit bitmap [2];
    bit approx [2];
    int base;
    int token;
    int end_share;
    int fail_share;
    int fill;
    int cut;
    int job;
    int jobs;
    int slot;
    int decided [3];
    logic [15:0] seen;
    bit stop;
    string heads [2];
    string what;
    decided = '{0, 0, 0};

    for (int config_index = 0; config_index < configs; config_index++) begin
      rules = $urandom_range(2, 1);
      rs = new(32'h9B0C_0000 + 32'(wide) * 32'h100 + 32'(config_index));
      track_letter_classes(rs);
      what = "";

      // Draw each link
      for (int r = 0; r < rules; r++) begin
        if (wide) begin
          gap_min[r] = ($urandom_range(1, 0) == 0) ? $urandom_range(8, 0) : $urandom_range(4000, 0);
          gap_max[r] = gap_min[r] + (($urandom_range(1, 0) == 0) ? $urandom_range(4095 - gap_min[r], 0) :
                                                                     $urandom_range(20, 0));
          if (gap_max[r] > 4095) gap_max[r] = 4095;
        end else begin
          gap_min[r] = $urandom_range(6, 0);
          if (gap_min[r] == 6) gap_min[r] = $urandom_range(40, 7);
          gap_max[r] = gap_min[r] + $urandom_range(8, 0);
          if ($urandom_range(3, 0) == 0) gap_max[r] = gap_min[r] + $urandom_range(60, 9);
        end
        // Let the next literal start with 'ab' at times, so that both components end in one group
        heads[r] = ($urandom_range(3, 0) == 0) ? "ab" : ((r == 0) ? "cd" : "ce");
        if (r == 1 && heads[0] == "ab") heads[r] = "ce";
        longest[r] = $urandom_range(10, 2);
        if ($urandom_range(3, 0) == 0) longest[r] = $urandom_range(64, 11);
        approx[r] = (longest[r] >= 4) && (longest[r] <= 32) && ($urandom_range(4, 0) == 0);
        counter[r] = $urandom_range(3, 0) == 0;
        bitmap[r] = !counter[r] && (gap_max[r] + longest[r] + approx[r] <= 63) && ($urandom_range(4, 0) == 0);
        tb_rule2(rs, r + 1, LIT_EXACT, "ab", approx[r] ? LIT_APPROX : LIT_EXACT, count_tail(heads[r], longest[r]),
                 gap_min[r], gap_max[r], counter[r] ? LINK_COUNTER : (bitmap[r] ? LINK_BITMAP : LINK_INTERVAL), 3);
        what = {what, $sformatf("%s'ab' then '%s' of %0d bytes%s, gap %0d to %0d, %s", (r > 0) ? "; " : "", heads[r],
                                longest[r], approx[r] ? " approximate" : "", gap_min[r], gap_max[r],
                                counter[r] ? "counter" : (bitmap[r] ? "bitmap" : "intervals"))};
        longest[r] += approx[r];
      end
      // Load it in the next slot
      slot = config_index % 8;
      tb_note($sformatf("ruleset %0d: %s", config_index, what));
      if (tb_slot_state[slot] == SLOT_ACTIVE) begin
        tb_retire(slot);
        tb_wait_slot(slot, SLOT_FREE, 200000, "slot free");
      end
      tb_load(slot, rs);

      for (int flow = 0; flow < PROBE_FLOWS; flow++) begin
        // Draw the stream with shares of its own
        count_stream_len = wide ? $urandom_range(PROBE_STREAM, 2000) : $urandom_range(400, 80);
        end_share = $urandom_range(50, 10);
        fail_share = end_share + (wide ? $urandom_range(4, 0) : $urandom_range(30, 2));
        for (int i = 0; i < count_stream_len; i++) count_stream[i] = "x";
        for (int i = 0; i < count_stream_len; ) begin
          token = $urandom_range(99, 0);
          if (token < end_share && i + 2 <= count_stream_len) begin
            count_stream[i] = "a";
            count_stream[i+1] = "b";
            i += 2;
          end else if (token < fail_share) begin
            count_stream[i] = ".";
            i++;
          end else if (token < fail_share + 3) begin
            for (int j = 0; j < longest[token % rules] - approx[token % rules] && i < count_stream_len; j++) begin
              count_stream[i] = (j < 2) ? heads[token % rules][j] : "y";
              i++;
            end
          end else begin
            fill = wide && $urandom_range(9, 0) == 0 ? $urandom_range(1500, 1) : 1 + $urandom_range(3, 0);
            i += fill;
          end
        end
        // Mark the flags the specification sets
        count_next_fail[count_stream_len] = count_stream_len + 1;
        for (int i = count_stream_len - 1; i >= 0; i--)
          count_next_fail[i] = (count_stream[i] == ".") ? i : count_next_fail[i+1];

        for (int i = 0; i < count_stream_len; i++) count_flag_at[i] = 16'h0;
        for (int r = 0; r < rules; r++)
          if (!bitmap[r]) count_flags(gap_min[r], gap_max[r], longest[r], counter[r]);

        // Cut it into one to three jobs, at an offset that often wraps the tracker's positions
        base = ($urandom_range(1, 0) == 0) ? 0 : 16384 * $urandom_range(3, 1) - $urandom_range(count_stream_len, 0);
        jobs = $urandom_range(3, 1);
        count_job_count[flow] = jobs;
        count_job_what[flow] = $sformatf("ruleset %0d flow %0d (%0d bytes at %0d)", config_index, flow,
                                         count_stream_len, base);
        cut = 0;
        for (int j = 0; j < jobs; j++) begin
          count_job_first[flow][j] = cut;
          tb_payload_len = (j == jobs - 1) ? count_stream_len - cut :
              $urandom_range((count_stream_len - cut) / 2, 1);
          for (int i = 0; i < tb_payload_len; i++) tb_payload[i] = count_stream[cut + i];
          count_job_status[flow][j] = 16'h0;
          for (int i = cut; i < cut + tb_payload_len; i++) count_job_status[flow][j] |= count_flag_at[i];
          tb_submit(0, 32'(9300 + 1000 * wide + config_index * PROBE_FLOWS + flow), slot, tb_slot_epoch[slot],
                    ((j == 0) ? 1 : 0) | ((j == jobs - 1) ? 2 : 0), 32'(base + cut), 64, job);
          count_job_ids[flow][j] = job;
          cut += tb_payload_len;
        end
      end
      tb_drain(wide ? 2000000 : 400000, "the ruleset's jobs");

      // Compare each flow's jobs up to its first flagged one
      for (int flow = 0; flow < PROBE_FLOWS; flow++) begin
        stop = 0;
        for (int j = 0; j < count_job_count[flow] && !stop; j++) begin
          job = count_job_ids[flow][j];
          seen = job_status[job];
          decided[(count_job_status[flow][j] == 16'h0) ? 0 : (count_job_status[flow][j][ST_OVERFLOW] ? 1 : 2)]++;
          expected_result = job_expected[job];
          if (seen != count_job_status[flow][j] ||
              (seen == 16'h0 && expected_result != null &&
               job_match_count[job] != 32'(expected_result.num_matches()))) begin
            tb_error($sformatf("%s, job %0d from %0d: status 0x%04h with %0d matches, expected 0x%04h",
                               count_job_what[flow], j, count_job_first[flow][j], seen, job_match_count[job],
                               count_job_status[flow][j]));
            count_failures++;
          end
          stop = count_job_status[flow][j] != 16'h0;
        end
      end
    end
    tb_note($sformatf("%0d clean, %0d OVERFLOW and %0d RETRIGGER jobs checked, %0d probe failures", decided[0],
                      decided[1], decided[2], count_failures));
  endtask

  task automatic test_count_random();
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(2, 5);
    count_random(60, 0);
  endtask

  task automatic test_count_random_wide();
    tb_cycle_limit = 8000000;
    tb_memory_stress();
    tb_init(2, 5);
    count_random(10, 1);
  endtask

  // Save entries whose intervals are not clipped to nothing but whose starts all end before
  // the job's last byte, so that no component of the next job can use them, and the same
  // with one entry among them that a longer next literal can still use
  task automatic test_save_unusable();
    ppk_ruleset rs;
    ppk_ruleset mixed;
    string text;
    string second;
    int rules;
    int usable;
    int job;
    int first_len;
    tb_cycle_limit = 300000;
    tb_memory_stress();
    tb_init(2, 5);
    // Take one more entry than a save keeps in the full build, and in the reduced build the
    // job's share, which a save keeps
    rules = (LANES > 1) ? 26 : 15;
    usable = rules / 2;
    rs = new(32'h9B0B_0060);
    mixed = new(32'h9B0B_0061);
    track_letter_classes(rs);
    track_letter_classes(mixed);
    text = "";
    for (int r = 0; r < rules; r++) begin
      tb_rule2(rs, r + 1, LIT_EXACT, $sformatf("%cq", 8'("A" + r)), LIT_EXACT, $sformatf("z%c", 8'("a" + r)), 0, 200,
               LINK_INTERVAL, 3);
      // Start one next literal at the '.', so it ends in the next job
      if (r == usable) second = ".xxxxQQ";
      else second = $sformatf("z%c", 8'("a" + r));
      tb_rule2(mixed, r + 1, LIT_EXACT, $sformatf("%cq", 8'("A" + r)), LIT_EXACT, second, 0, 200, LINK_INTERVAL, 3);
      text = {text, $sformatf("%cq", 8'("A" + r))};
    end
    tb_load(0, rs);
    tb_load(1, mixed);

    // End the job 4 bytes after the '.', so each entry's latest start is 4 bytes back
    text = {text, ".xxxx"};
    tb_note($sformatf("%0d ends, '.' after the last, then 4 bytes: starts end 4 bytes before the last byte", rules));
    tb_set_payload(text);
    tb_submit(0, 32'd9400, 0, tb_slot_epoch[0], 1, 32'd0, 16, job);
    tb_drain(20000, "the job");
    count_check("entries no next job can use at the save", job, 16'h0);
    runs_saved("entries no next job can use at the save", 9400, 0, 0);

    // Save only the entry of rule usable + 1, whose 7-byte literal from the '.' ends at 'QQ'
    tb_note($sformatf("the same with a 7-byte next literal for rule %0d: one entry of %0d usable", usable + 1,
                      rules));
    tb_set_payload(text);
    tb_submit(0, 32'd9401, 1, tb_slot_epoch[1], 1, 32'd0, 16, job);
    tb_drain(20000, "the job");
    count_check("one usable entry at the save", job, 16'h0);
    runs_saved("one usable entry at the save", 9401, 1, 0);
    tb_set_payload("QQxx");
    first_len = text.len();
    tb_submit(0, 32'd9401, 1, tb_slot_epoch[1], 2, 32'(first_len), 16, job);
    tb_drain(20000, "the next job");
    runs_expect("the flow's next job", job, 16'h0, 1, usable + 1, text.len() + 1);
  endtask
