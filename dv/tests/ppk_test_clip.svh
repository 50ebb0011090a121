// Class clip tests

  localparam int CLIP_CLASS = 3;
  localparam int CLIP_NEXT_LEN = 2;

  // Outcomes of a case as the specification decides it
  localparam int CLIP_CLEAN = 0;
  localparam int CLIP_OVERFLOW = 1;
  localparam int CLIP_UNDECIDED = 2;
  localparam int CLIP_LOSS = 3;

  int    clip_expect [JOBS];
  string clip_what [JOBS];
  int    clip_failures = 0;

  // Queues of the tasks below, kept static because Icarus crashes on the size of a queue
  // that is local to an automatic task
  int    clip_next_fail [$];
  int    clip_ends [$];
  int    clip_jobs [$];
  int    clip_retrigger [$];
  int    clip_firsts [$];
  int    clip_seconds [$];

  // Letters but 'c' have the link's class and '.' has none, so that a 'cd' can start
  // exactly on a failing byte
  function automatic void clip_classes(input ppk_ruleset rs);
    for (int b = 0; b < 256; b++)
      if (b == "c") rs.set_byte_class(b, 16'hFFFF & ~(16'd1 << CLIP_CLASS));
      else if ((b >= "a" && b <= "z") || (b >= "A" && b <= "Z")) rs.set_byte_class(b, 16'hFFFF);
      else if (b == ".") rs.set_byte_class(b, 16'h0000);
  endfunction

  function automatic bit clip_fails(input byte unsigned value);
    return !((value >= "a" && value <= "z") || (value >= "A" && value <= "Z")) || value == "c";
  endfunction

  function automatic string clip_fill(input int count);
    string text;
    text = "";
    for (int i = 0; i < count; i++) text = {text, "x"};
    return text;
  endfunction

  // An end of 'ab' whose failing byte follows it at distance, so at its end plus distance
  function automatic string clip_unit(input int distance);
    return {"ab", clip_fill(distance - 1), "."};
  endfunction

  // A last end of 'ab' and a 'cd' at exactly the gap minimum, whose 'c' fails the class
  function automatic string clip_tail(input int gap_min);
    return {"ab", clip_fill(gap_min), "cd"};
  endfunction

  // Count the disjoint non-empty intervals of the 'ab' to 'cd' link over a stream, at
  // every end of 'ab' within positions first to last. An end e allows starts e+1+gap_min
  // to e+1+gap_max, and the first failing byte after it clips them to at or before that
  // byte. Two counts bound the one that Match semantics gives: lower holds only the starts
  // that a 'cd' ending after the new end can still use, merging touching runs, and upper
  // holds every end within the link's horizon, merging only runs that share a start. Each
  // case is built so that both give the same outcome, and one where they differ fails.
  task automatic clip_count(input string text, input int first, input int last, input int gap_min, input int gap_max,
                            output int lower, output int upper);
    int oldest;
    int horizon;
    int low;
    int high;
    int run_lower;
    int run_upper;
    int lower_high;
    int upper_high;
    bit lower_open;
    bit upper_open;
    lower = 0;
    upper = 0;
    horizon = gap_max + CLIP_NEXT_LEN;
    clip_next_fail.delete();
    clip_ends.delete();

    // Find the first failing byte at or after each position
    for (int p = 0; p <= text.len(); p++) clip_next_fail.push_back(text.len());
    for (int p = text.len() - 1; p >= 0; p--) clip_next_fail[p] = clip_fails(text[p]) ? p : clip_next_fail[p+1];

    oldest = 0;
    for (int p = 1; p < text.len(); p++) begin
      if (text[p-1] != "a" || text[p] != "b") continue;
      clip_ends.push_back(p);
      if (p < first || p > last) continue;
      while (p - clip_ends[oldest] > horizon) oldest++;

      // Ends are in order, so their intervals come sorted by first start
      run_lower = 0;
      run_upper = 0;
      lower_open = 0;
      upper_open = 0;
      lower_high = 0;
      upper_high = 0;
      for (int i = oldest; i < clip_ends.size(); i++) begin
        low = clip_ends[i] + 1 + gap_min;
        high = clip_ends[i] + 1 + gap_max;
        if (clip_next_fail[clip_ends[i]+1] < p && clip_next_fail[clip_ends[i]+1] < high) high = clip_next_fail[clip_ends[i]+1];
        if (low > high) continue;
        if (!upper_open || low > upper_high) begin
          run_upper++;
          upper_open = 1;
          upper_high = high;
        end else if (high > upper_high) upper_high = high;
        if (low < p + 2 - CLIP_NEXT_LEN) low = p + 2 - CLIP_NEXT_LEN;
        if (low > high) continue;
        if (!lower_open || low > lower_high + 1) begin
          run_lower++;
          lower_open = 1;
          lower_high = high;
        end else if (high > lower_high) lower_high = high;
      end
      if (run_lower > lower) lower = run_lower;
      if (run_upper > upper) upper = run_upper;
    end
  endtask

  function automatic int clip_decide(input int lower, input int upper);
    if (upper <= 4) return CLIP_CLEAN;
    if (lower >= 5) return CLIP_OVERFLOW;
    return CLIP_UNDECIDED;
  endfunction

  function automatic string clip_outcome(input int outcome);
    case (outcome)
      CLIP_CLEAN: return "clean";
      CLIP_OVERFLOW: return "OVERFLOW";
      CLIP_LOSS: return "STATE_LOSS";
      default: return "undecided";
    endcase
  endfunction

  // Retire the slot if a ruleset holds it, then load one 'ab' to 'cd' rule
  task automatic clip_load(input int slot, input int gap_min, input int gap_max, input ppk_link_form_e form);
    ppk_ruleset rs;
    if (tb_slot_state[slot] == SLOT_ACTIVE) begin
      tb_retire(slot);
      tb_wait_slot(slot, SLOT_FREE, 200000, $sformatf("slot %0d free", slot));
    end
    rs = new(32'hC11B_0000 + 32'(gap_min * 8 + slot));
    clip_classes(rs);
    tb_rule2(rs, 1, LIT_EXACT, "ab", LIT_EXACT, "cd", gap_min, gap_max, form, CLIP_CLASS);
    tb_load(slot, rs);
  endtask

  // Submit one stream piece and note what the specification decides for it
  task automatic clip_submit(input int slot, input logic [31:0] flow, input int flags, input int offset,
                             input string text, input int outcome, input string what, output int job);
    tb_set_payload(text);
    tb_submit(flow % 2, flow, slot, tb_slot_epoch[slot], flags, 32'(offset), 64, job);
    clip_expect[job] = outcome;
    clip_what[job] = what;
  endtask

  // Check a job against its decided outcome
  function automatic void clip_check(input int job);
    ppk_ref_job_result expected_result;
    logic [15:0] status;
    logic [15:0] expected;
    int reference;
    bit ok;
    string seen;
    string also;
    status = job_status[job];
    expected_result = job_expected[job];
    reference = -1;
    if (expected_result != null) reference = expected_result.num_matches();
    seen = $sformatf("status 0x%04h with %0d matches", status, job_match_count[job]);
    tb_note($sformatf("%s: expected %s, %s, reference %0d matches", clip_what[job],
                      clip_outcome(clip_expect[job]), seen, reference));
    also = "";
    if (clip_expect[job] == CLIP_CLEAN) begin
      expected = 16'h0000;
      ok = status == expected && job_match_count[job] == 32'(reference);
      also = $sformatf(" with the reference's %0d matches", reference);
    end else if (clip_expect[job] == CLIP_OVERFLOW) begin
      expected = 16'd1 << ST_OVERFLOW;
      ok = status == expected;
    end else if (clip_expect[job] == CLIP_LOSS) begin
      expected = 16'd1 << ST_STATE_LOSS;
      ok = status[ST_STATE_LOSS];
    end else begin
      tb_error($sformatf("%s: the specification does not decide this case, so the test is built wrong",
                         clip_what[job]));
      clip_failures++;
      return;
    end
    if (!ok) begin
      tb_error($sformatf("%s: %s, expected status 0x%04h%s", clip_what[job], seen, expected, also));
      clip_failures++;
    end
  endfunction

  // Empties, then live ends spaced so that their intervals are disjoint, then the tail
  function automatic string clip_live_text(input int gap_min, input int gap_max, input int empties, input int live);
    string text;
    int spacing;
    text = "";
    spacing = gap_max - gap_min + 2;
    if (spacing < 2) spacing = 2;
    for (int k = 0; k < empties; k++)
      text = {text, clip_unit((k % 2 == 0) ? gap_min : $urandom_range(gap_min, 1))};
    for (int k = 1; k < live; k++) text = {text, "ab", clip_fill(spacing - 2)};
    return {text, clip_tail(gap_min)};
  endfunction

  // Ends that keep starts, every period, with empties between them, then the tail one
  // period after the last keeping end. A period of the horizon over live - 1 holds live
  // keeping ends within each horizon.
  task automatic clip_keep_text(input int gap_min, input int gap_max, input int live, output string text,
                                output int tail_at);
    int horizon;
    int period;
    int periods;
    int length;
    int distance;
    text = "";
    horizon = gap_max + CLIP_NEXT_LEN;
    period = (live > 1) ? horizon / (live - 1) : horizon + 1;
    if (period < gap_min + 8) period = gap_min + 8;
    periods = live + 3;
    if (periods * period > 12000) periods = 12000 / period;
    if (periods < 1) periods = 1;
    for (int k = 0; k < periods; k++) begin
      length = 0;
      distance = gap_min + 1 + ((k % 2 == 0) ? 0 : 3);
      text = {text, clip_unit(distance)};
      length += distance + 2;
      if (gap_min > 0)
        while (1) begin
          distance = ((k + length) % 2 == 0) ? gap_min : $urandom_range(gap_min, 1);
          if (length + distance + 2 > period) break;
          text = {text, clip_unit(distance)};
          length += distance + 2;
        end
      text = {text, clip_fill(period - length)};
    end
    tail_at = text.len();
    text = {text, clip_tail(gap_min)};
  endtask

  // Several gap minimums and maximums, with empties before live ends and between keeping ends
  task automatic test_clip_gap_sweep();
    int gap_mins [9] = '{0, 1, 2, 5, 20, 63, 64, 100, 1000};
    int gap_widths [3] = '{0, 2, 200};
    int configs;
    int gap_min;
    int gap_max;
    int slot;
    int job;
    int lower;
    int upper;
    int outcome;
    int tail_at;
    int overflows;
    string text;
    string what;
    clip_jobs.delete();
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(2, 5);

    // Check the count on two streams worked by hand
    text = "";
    for (int i = 0; i < 8; i++) text = {text, "ab."};
    text = {text, "ab", clip_fill(40), "cd"};
    clip_count(text, 0, text.len() - 1, 20, 200, lower, upper);
    if (lower != 1 || upper != 1)
      tb_error($sformatf("count of 'ab.' eight times, 'ab', 40 'x' and 'cd' at gap 20 to 200: %0d to %0d, expected 1",
                         lower, upper));
    text = {"ababababab", clip_fill(20), "cd"};
    clip_count(text, 0, text.len() - 1, 20, 20, lower, upper);
    if (lower != 5 || upper != 5)
      tb_error($sformatf("count of five ends two apart at gap 20 to 20: %0d to %0d, expected 5", lower, upper));

    configs = 0;
    overflows = 0;
    for (int m = 0; m < 9; m++)
      for (int w = 0; w < 4; w++) begin
        gap_min = gap_mins[m];
        if (w < 3) gap_max = gap_min + gap_widths[w];
        else if (gap_min == 5) gap_max = 4095;
        else continue;
        slot = configs % 8;
        configs++;
        tb_drain(400000, "the jobs of the slot's last ruleset");
        tb_note($sformatf("'ab' then 'cd', gap %0d to %0d, class %0d, in slot %0d", gap_min, gap_max, CLIP_CLASS,
                          slot));
        clip_load(slot, gap_min, gap_max, LINK_INTERVAL);

        // Empties, then one to five live ends
        for (int live = 1; live <= 5; live++) begin
          text = clip_live_text(gap_min, gap_max, (gap_min > 0) ? 8 : 0, live);
          clip_count(text, 0, text.len() - 1, gap_min, gap_max, lower, upper);
          outcome = clip_decide(lower, upper);
          if (outcome == CLIP_OVERFLOW) overflows++;
          what = $sformatf("gap %0d to %0d, %0d empties then %0d live ends (%0d bytes), %0d to %0d intervals",
                           gap_min, gap_max, (gap_min > 0) ? 8 : 0, live, text.len(), lower, upper);
          clip_submit(slot, 32'(3100 + clip_jobs.size()), 3, 0, text, outcome, what, job);
          clip_jobs.push_back(job);
        end

        // Keeping ends among empties, one to four within each horizon
        for (int live = 1; live <= 4; live++) begin
          clip_keep_text(gap_min, gap_max, live, text, tail_at);
          clip_count(text, 0, text.len() - 1, gap_min, gap_max, lower, upper);
          outcome = clip_decide(lower, upper);
          what = $sformatf("gap %0d to %0d, keeping ends for %0d within a horizon among empties (%0d bytes), %0d to %0d intervals",
                           gap_min, gap_max, live, text.len(), lower, upper);
          clip_submit(slot, 32'(3100 + clip_jobs.size()), 3, 0, text, outcome, what, job);
          clip_jobs.push_back(job);
        end
      end
    tb_drain(400000, "the last jobs");

    tb_note($sformatf("%0d jobs of %0d rulesets, %0d of them decided OVERFLOW", clip_jobs.size(), configs, overflows));
    if (overflows == 0) tb_error("no case reached a fifth disjoint interval");
    for (int i = 0; i < clip_jobs.size(); i++) clip_check(clip_jobs[i]);
    tb_note($sformatf("%0d of %0d jobs failed", clip_failures, clip_jobs.size()));
  endtask

  // Non-empty, empty, empty and non-empty intervals in order, then more ends
  task automatic test_clip_middle();
    int gap_mins [4] = '{4, 5, 20, 63};
    int gap_min;
    int gap_max;
    int job;
    int lower;
    int upper;
    int first_end;
    string text;
    string what;
    clip_jobs.delete();
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(2, 5);

    for (int m = 0; m < 4; m++) begin
      gap_min = gap_mins[m];
      gap_max = 4 * gap_min + 40;
      tb_note($sformatf("'ab' then 'cd', gap %0d to %0d, class %0d", gap_min, gap_max, CLIP_CLASS));
      clip_load(m, gap_min, gap_max, LINK_INTERVAL);

      // Ends at 1, 3 and 5, then a failing byte at the first one's first start, which
      // keeps that start and empties the other two
      first_end = 1;
      text = {"ababab", clip_fill(gap_min - 4), "."};
      for (int k = 0; k < 3; k++) text = {text, clip_unit(gap_min + 3)};
      clip_count(text, 0, text.len() - 1, gap_min, gap_max, lower, upper);
      what = $sformatf("gap %0d to %0d, ends kept, emptied, emptied, then three kept (%0d bytes), %0d to %0d intervals",
                       gap_min, gap_max, text.len(), lower, upper);
      clip_submit(m, 32'(3500 + clip_jobs.size()), 3, 0, text, clip_decide(lower, upper), what, job);
      clip_jobs.push_back(job);

      // The same, and a live end once the first one's horizon has passed
      text = {text, clip_fill(first_end + gap_max + CLIP_NEXT_LEN + 2 - text.len())};
      text = {text, clip_tail(gap_min)};
      clip_count(text, 0, text.len() - 1, gap_min, gap_max, lower, upper);
      what = $sformatf("gap %0d to %0d, kept, emptied, emptied, three kept and a live end (%0d bytes), %0d to %0d intervals",
                       gap_min, gap_max, text.len(), lower, upper);
      clip_submit(m, 32'(3500 + clip_jobs.size()), 3, 0, text, clip_decide(lower, upper), what, job);
      clip_jobs.push_back(job);

      // The same with the two emptied ends left out
      text = {"ab", clip_fill(4), text.substr(6, text.len() - 1)};
      clip_count(text, 0, text.len() - 1, gap_min, gap_max, lower, upper);
      what = $sformatf("gap %0d to %0d, kept, three kept and a live end, no emptied end (%0d bytes), %0d to %0d intervals",
                       gap_min, gap_max, text.len(), lower, upper);
      clip_submit(m, 32'(3500 + clip_jobs.size()), 3, 0, text, clip_decide(lower, upper), what, job);
      clip_jobs.push_back(job);
    end
    tb_drain(100000, "the jobs");
    for (int i = 0; i < clip_jobs.size(); i++) clip_check(clip_jobs[i]);
    tb_note($sformatf("%0d of %0d jobs failed", clip_failures, clip_jobs.size()));
  endtask

  // A counter entry emptied by a failing byte holds no allowed start, so a second end
  // is kept and sets no RETRIGGER, while a second end on a live entry sets it
  task automatic test_clip_counter();
    int gap_mins [4] = '{1, 5, 20, 63};
    int gap_min;
    int gap_max;
    int distance;
    int job;
    string text;
    string what;
    clip_jobs.delete();
    clip_retrigger.delete();
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(2, 5);

    for (int m = 0; m < 4; m++) begin
      gap_min = gap_mins[m];
      gap_max = gap_min + 30;
      tb_note($sformatf("'ab' then 'cd' in counter form, gap %0d to %0d, class %0d", gap_min, gap_max, CLIP_CLASS));
      clip_load(m, gap_min, gap_max, LINK_COUNTER);

      // First end emptied at its gap minimum or before, second end right after or later
      for (int k = 0; k < 4; k++) begin
        distance = (k < 2) ? gap_min : $urandom_range(gap_min, 1);
        text = {clip_unit(distance), clip_fill((k % 2 == 0) ? 0 : 3), clip_tail(gap_min)};
        what = $sformatf("counter gap %0d to %0d, first end emptied by '.' %0d after it, second end %0d after it",
                         gap_min, gap_max, distance, distance + 2 + ((k % 2 == 0) ? 0 : 3));
        clip_submit(m, 32'(3700 + clip_jobs.size() + clip_retrigger.size()), 3, 0, text, CLIP_CLEAN, what, job);
        clip_jobs.push_back(job);
      end

      // Control: the first end stays live, so the second sets RETRIGGER
      text = {clip_unit(gap_min), clip_tail(gap_min)};
      text[gap_min + 1] = "x";
      what = $sformatf("counter gap %0d to %0d, second end %0d after a live first end", gap_min, gap_max,
                       gap_min + 2);
      clip_submit(m, 32'(3700 + clip_jobs.size() + clip_retrigger.size()), 3, 0, text, CLIP_CLEAN, what, job);
      clip_retrigger.push_back(job);
    end
    tb_drain(100000, "the jobs");
    for (int i = 0; i < clip_jobs.size(); i++) clip_check(clip_jobs[i]);
    for (int i = 0; i < clip_retrigger.size(); i++) begin
      job = clip_retrigger[i];
      tb_note($sformatf("%s: expected RETRIGGER, status 0x%04h", clip_what[job], job_status[job]));
      if (job_status[job] != (16'd1 << ST_RETRIGGER)) begin
        tb_error($sformatf("%s: status 0x%04h, expected 0x%04h", clip_what[job], job_status[job],
                           16'd1 << ST_RETRIGGER));
        clip_failures++;
      end
    end
    tb_note($sformatf("%0d of %0d jobs failed", clip_failures, clip_jobs.size() + clip_retrigger.size()));
  endtask

  // Clipped intervals carried in the saved state from one job of a flow to the next
  task automatic test_clip_save();
    int gap_mins [5] = '{5, 20, 63, 20, 63};
    int gap_maxs [5] = '{60, 120, 250, 20, 65};
    int lives [5] = '{0, 0, 0, 5, 4};
    int gap_min;
    int gap_max;
    int tail_at;
    int start;
    int step;
    int lower;
    int upper;
    int outcome;
    int job;
    logic [31:0] flow;
    string text;
    string what;
    clip_firsts.delete();
    clip_seconds.delete();
    tb_cycle_limit = 1500000;
    tb_memory_stress();
    tb_init(2, 5);

    flow = 3800;
    for (int m = 0; m < 5; m++) begin
      gap_min = gap_mins[m];
      gap_max = gap_maxs[m];
      tb_note($sformatf("'ab' then 'cd', gap %0d to %0d, class %0d", gap_min, gap_max, CLIP_CLASS));
      clip_load(m, gap_min, gap_max, LINK_INTERVAL);

      // Keeping ends among empties, or empties then live ends
      if (lives[m] > 0) begin
        text = clip_live_text(gap_min, gap_max, 8, lives[m]);
        tail_at = text.len() - (gap_min + 4) - ((gap_max - gap_min > 0) ? gap_max - gap_min + 2 : 2) * (lives[m] - 1);
      end else begin
        clip_keep_text(gap_min, gap_max, 3, text, tail_at);
      end
      start = tail_at - 2 * (gap_min + 6);
      if (start < 1) start = 1;
      step = (text.len() - start) / 80 + 1;
      tb_note($sformatf("%0d bytes split at %0d to %0d, every %0d", text.len(), start, text.len() - 1, step));
      for (int split = start; split < text.len(); split += step) begin
        clip_count(text, 0, split - 1, gap_min, gap_max, lower, upper);
        outcome = clip_decide(lower, upper);
        what = $sformatf("gap %0d to %0d, flow %0d, bytes 0 to %0d of %0d, %0d to %0d intervals", gap_min, gap_max,
                         flow, split - 1, text.len(), lower, upper);
        clip_submit(m, flow, 1, 0, text.substr(0, split - 1), outcome, what, job);
        clip_firsts.push_back(job);

        // The second job counts its own ends against the state carried over
        clip_count(text, split, text.len() - 1, gap_min, gap_max, lower, upper);
        outcome = (outcome == CLIP_OVERFLOW) ? CLIP_LOSS : clip_decide(lower, upper);
        what = $sformatf("gap %0d to %0d, flow %0d, bytes %0d to %0d, %0d to %0d intervals", gap_min, gap_max, flow,
                         split, text.len() - 1, lower, upper);
        clip_submit(m, flow, 2, split, text.substr(split, text.len() - 1), outcome, what, job);
        clip_seconds.push_back(job);
        flow++;
      end
      tb_drain(400000, "the two-job flows");
    end

    for (int i = 0; i < clip_firsts.size(); i++) begin
      clip_check(clip_firsts[i]);
      clip_check(clip_seconds[i]);
    end
    tb_note($sformatf("%0d of %0d jobs failed", clip_failures, 2 * clip_firsts.size()));
  endtask
