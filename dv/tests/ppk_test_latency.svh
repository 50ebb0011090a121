// Completion latency with tracker saves

  localparam int SAVE_FLOW_BASE = 4100;
  localparam int SAVE_WARM_FLOW_BASE = 4300;
  localparam int SAVE_EVICT_FLOW_BASE = 4400;
  localparam int SAVE_HELD_FLOW_BASE = 4700;
  localparam int SAVE_HELD_WARM_FLOW_BASE = 4720;
  localparam int SAVE_HELD_SLOT = 2;
  localparam int SAVE_HELD_FLOWS = 4;
  localparam int SAVE_HELD_CASES = 4;
  localparam int SAVE_QUEUE_FLOW_BASE = 4740;
  localparam int SAVE_QUEUE_SIZES = 3;
  localparam int SAVE_DRAWS = 4;
  localparam int SAVE_DRAW_SLOT = 3;
  localparam int SAVE_DRAW_FLOW_BASE = 4750;
  localparam int SAVE_DRAW_WARM_FLOW_BASE = 4770;
  localparam int HELD_AT_START = 0;
  localparam int HELD_AT_END = 1;
  localparam int HELD_NONE = 2;
  localparam int SAVE_GROUP = 8;
  localparam int SAVE_CAPACITY = 32;

  int    save_worst = 0;
  int    save_last_latency = 0;
  string save_worst_what = "none";
  int    save_misses = 0;

  // First and next literal of live rule r
  function automatic string save_live_head(input int r);
    return $sformatf("%cq", 8'("A" + r));
  endfunction

  function automatic string save_live_tail(input int r);
    return $sformatf("z%c", 8'("a" + r));
  endfunction

  // Letters whose 4-byte windows are the first literals of the clipped rules, eight rules
  // to a window
  function automatic string save_clip_run(input int windows);
    string letters;
    letters = "ABCDEFGHIJKLMNOP";
    return letters.substr(0, windows + 2);
  endfunction

  // Slot 0: rules 'Aq' to 'Zq', each then 'za' to 'zz' through intervals of gap 0 to 3,000
  // with no class
  task automatic save_load_live();
    ppk_ruleset rs;
    rs = new(32'h5A7E_0001);
    for (int r = 0; r < TRACK_SAVE_LIMIT + 1; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, save_live_head(r), LIT_EXACT, save_live_tail(r), 0, 3000, LINK_INTERVAL, -1);
    tb_load(0, rs);
  endtask

  // Slot 1: the usable count of rules from the 4-byte windows of the run, each then a
  // 3-byte literal through intervals of gap 20 to 200 with class 3, which '.' fails
  task automatic save_load_clipped();
    ppk_ruleset rs;
    string run;
    rs = new(32'h5A7E_0002);
    track_letter_classes(rs);
    run = save_clip_run((TRACK_USABLE + SAVE_GROUP - 1) / SAVE_GROUP);
    for (int r = 0; r < TRACK_USABLE; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, run.substr(r / SAVE_GROUP, r / SAVE_GROUP + 3), LIT_EXACT,
               $sformatf("z%c%c", 8'("a" + r / 26), 8'("a" + r % 26)), 20, 200, LINK_INTERVAL, 3);
    tb_load(1, rs);
  endtask

  // Start a flow with a job of dots, so that its context is valid and holds no entries
  task automatic save_start(input int flow, input int slot);
    runs_fill(64, ".");
    submit_next(0, flow, slot, 1, SAVE_CAPACITY);
    tb_drain(50000, "flow start job");
  endtask

  // Run the prepared payload as the flow's next job alone on an idle lane, with its context
  // expected in the cache or not, then print its latency and hold it to the target
  task automatic save_time_job(input string what, input int flow, input int slot, input bit cached,
                               output int job);
    longint signed latency;
    logic [31:0] misses_before;
    logic [31:0] misses_after;
    int lane_used;
    int lanes_used;
    string line;
    tb_perf(PERF_CTX_MISSES, misses_before);
    perf_counters_clear();
    submit_next(0, flow, slot, 0, SAVE_CAPACITY);
    job = int'((tb_job_serial - 1) % JOBS);
    tb_drain(50000, what);
    perf_counters_read(what);
    tb_perf(PERF_CTX_MISSES, misses_after);
    if (misses_after != misses_before + (cached ? 0 : 1))
      tb_error($sformatf("%s: %0d context misses, expected %0d", what, misses_after - misses_before,
                         cached ? 0 : 1));

    // Find the one lane that scanned
    lane_used = 0;
    lanes_used = 0;
    for (int lane = 0; lane < LANES; lane++)
      if (lane_state_cycles(lane, LS_SCAN) != 0) begin
        lane_used = lane;
        lanes_used++;
      end
    if (lanes_used != 1) tb_error($sformatf("%s: %0d lanes scanned the job", what, lanes_used));

    latency_of(job, latency);
    save_last_latency = int'(latency);
    line = $sformatf("%s: %0d bytes in %0d segments on lane %0d, status 0x%04h, record write address +%0d",
                     what, job_len[job], latency_segments(job), lane_used, job_status[job], latency);
    line = {line, $sformatf(", lane cycles end %0d, verifier %0d, tracker %0d, bank %0d, context %0d",
                            lane_state_cycles(lane_used, LS_END), lane_state_cycles(lane_used, LS_VERIFIER),
                            lane_state_cycles(lane_used, LS_TRACKER), lane_state_cycles(lane_used, LS_BANK),
                            lane_state_cycles(lane_used, LS_CONTEXT))};
    if (latency > LATENCY_TARGET) line = {line, ", above the target"};
    tb_note(line);
    perf_report($sformatf("completion latency, %s", what), real'(latency), "cycles", "at most 96");
    if (latency > save_worst) begin
      save_worst = int'(latency);
      save_worst_what = what;
    end
    if (latency > LATENCY_TARGET) begin
      save_misses++;
      tb_error($sformatf("completion latency of %0d cycles for %s, above %0d", latency, what, LATENCY_TARGET));
    end
  endtask

  // Saved entry count of a flow's context, after a FLUSH
  task automatic save_count(input string what, input int flow, output int entries);
    bit valid;
    bit loss_valid;
    int slot;
    int epoch;
    int tail_count;
    logic [31:0] generation;
    logic [31:0] next_offset;
    logic [31:0] loss_offset;
    logic [31:0] flow_id;
    rows_flush(what);
    rows_header(flow, valid, loss_valid, slot, epoch, entries, generation, next_offset, loss_offset, flow_id,
                tail_count);
    tb_note($sformatf("%s: context valid %0d with %0d entries saved", what, valid, entries));
    if (!valid) tb_error($sformatf("%s: context not valid after the job", what));
  endtask

  // A job that leaves count live entries, their ends 8 bytes apart from the job's start or
  // up to 5 bytes before its last byte, then the flow's next job, which holds their next
  // literals. Each is timed. The first must save the entries and set OVERFLOW only beyond
  // the save limit, and the next must match every saved entry.
  task automatic save_live_case(input int flow, input int count, input int size, input bit at_end,
                                input bit cached);
    string layout;
    string what;
    int job;
    int entries;
    logic [15:0] status;
    layout = $sformatf("%0d live entries, %0d bytes, ends at the %s", count, size, at_end ? "end" : "start");
    what = $sformatf("%s, context %s", layout, cached ? "cached" : "not cached");
    runs_fill(size, ".");
    for (int r = 0; r < count; r++) tb_plant(save_live_head(r), at_end ? size - 8 * (count - r) + 2 : 8 * r + 4);
    save_time_job(what, flow, 0, cached, job);
    status = (count > TRACK_SAVE_LIMIT) ? (16'd1 << ST_OVERFLOW) : 16'h0;
    if (job_status[job] != status)
      tb_error($sformatf("%s: status 0x%04h, expected 0x%04h", what, job_status[job], status));
    save_count(what, flow, entries);
    if (entries != ((count < TRACK_SAVE_LIMIT) ? count : TRACK_SAVE_LIMIT))
      tb_error($sformatf("%s: %0d entries saved, expected %0d", what, entries,
                         (count < TRACK_SAVE_LIMIT) ? count : TRACK_SAVE_LIMIT));

    // Use the saved entries in the next job
    runs_fill(128, ".");
    for (int r = 0; r < count; r++) tb_plant(save_live_tail(r), 4 * r + 2);
    what = $sformatf("next job after %s, context cached, %0d entries restored", layout, entries);
    save_time_job(what, flow, 0, 1, job);
    if (count > TRACK_SAVE_LIMIT) begin
      if (!job_status[job][ST_STATE_LOSS])
        tb_error($sformatf("%s: status 0x%04h without STATE_LOSS after an OVERFLOW", what, job_status[job]));
    end else if (job_status[job] != 16'h0 || job_match_count[job] != count)
      tb_error($sformatf("%s: status 0x%04h with %0d matches, expected clean with %0d", what, job_status[job],
                         job_match_count[job], count));
  endtask

  // A job whose entries are all clipped to nothing by the '.' after the run, which lies
  // distance bytes before the job's last byte. Its status and saved entries are printed.
  task automatic save_clipped_case(input int flow, input int windows, input int distance, input int size,
                                   input bit cached);
    string what;
    string run;
    int count;
    int job;
    int entries;
    count = (SAVE_GROUP * windows < TRACK_USABLE) ? SAVE_GROUP * windows : TRACK_USABLE;
    run = save_clip_run(windows);
    what = $sformatf("%0d clipped entries, '.' %0d before the last byte, %0d bytes, context %s", count, distance,
                     size, cached ? "cached" : "not cached");
    runs_fill(size, ".");
    tb_plant(run, size - 1 - distance - run.len());
    save_time_job(what, flow, 1, cached, job);
    save_count(what, flow, entries);
  endtask

  // First literals of the held rules, fixed or drawn
  string save_heads [TRACK_SAVE_LIMIT];

  // Rule r's first literal is its letter five times
  function automatic void save_heads_fixed();
    byte letter;
    for (int r = 0; r < TRACK_SAVE_LIMIT; r++) begin
      letter = 8'("A" + r);
      save_heads[r] = $sformatf("%c%c%c%c%c", letter, letter, letter, letter, letter);
    end
  endfunction

  // Draw distinct five-letter upper-case first literals
  function automatic void save_heads_draw();
    byte letters [5];
    bit clash;
    for (int r = 0; r < TRACK_SAVE_LIMIT; r++) begin
      clash = 1;
      while (clash) begin
        for (int i = 0; i < 5; i++) letters[i] = byte'($urandom_range(8'h5A, 8'h41));
        save_heads[r] = $sformatf("%c%c%c%c%c", letters[0], letters[1], letters[2], letters[3], letters[4]);
        clash = 0;
        for (int q = 0; q < r; q++)
          if (save_heads[q] == save_heads[r]) clash = 1;
      end
    end
  endfunction

  function automatic string save_heads_list();
    string line;
    line = save_heads[0];
    for (int r = 1; r < TRACK_SAVE_LIMIT; r++) line = {line, " ", save_heads[r]};
    return line;
  endfunction

  function automatic string save_held_tail(input int r);
    return $sformatf("zq%c", 8'("a" + r));
  endfunction

  // One rule per saved entry, a first literal then 'zq' and a letter through intervals of
  // gap 0 to 3,000 with no class
  task automatic save_load_held(input int slot);
    ppk_ruleset rs;
    rs = new(32'h5A7E_0000 + 32'(slot + 1));
    for (int r = 0; r < TRACK_SAVE_LIMIT; r++)
      tb_rule2(rs, r + 1, LIT_EXACT, save_heads[r], LIT_EXACT, save_held_tail(r), 0, 3000, LINK_INTERVAL, -1);
    tb_load(slot, rs);
  endtask

  // Fill size bytes of '.' and place every first literal, each then a '.', at the start or
  // at the end
  function automatic void save_held_fill(input int size, input bit at_end);
    int first;
    runs_fill(size, ".");
    first = at_end ? size - 6 * TRACK_SAVE_LIMIT : 0;
    for (int r = 0; r < TRACK_SAVE_LIMIT; r++) tb_plant(save_heads[r], first + 6 * r);
  endfunction

  // Put a slot's tables in every lane with twelve one-job flows
  task automatic save_held_warm_up(input int slot, input int flow_base);
    int job;
    tb_note($sformatf("warm-up: a job of 300 bytes on each of %0d flows of slot %0d", LATENCY_FLOWS, slot));
    perf_counters_clear();
    tb_hold_doorbell = 1;
    for (int f = 0; f < LATENCY_FLOWS; f++) begin
      runs_fill(300, ".");
      tb_submit(f % 2, 32'(flow_base + f), slot, tb_slot_epoch[slot], 3, 32'd0, SAVE_CAPACITY, job);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(200000, "held slot warm-up jobs");
    perf_counters_read($sformatf("slot %0d warm-up", slot));
    for (int lane = 0; lane < LANES; lane++)
      if (lane_state_cycles(lane, LS_SCAN) == 0)
        tb_error($sformatf("lane %0d scanned no slot %0d warm-up job, so it may lack the slot's tables", lane, slot));
  endtask

  // Start each flow with every first literal and 300 '.', which saves an entry per rule,
  // and continue it with 300 '.'
  task automatic save_held_start(input int slot, input int flow_base, input int flows);
    int flow;
    int entries;
    for (int f = 0; f < flows; f++) begin
      flow = flow_base + f;
      save_held_fill(6 * TRACK_SAVE_LIMIT + 300, 0);
      submit_next(0, flow, slot, 1, SAVE_CAPACITY);
      tb_drain(50000, "held flow start job");
      save_count($sformatf("flow %0d, first job", flow), flow, entries);
      if (entries != TRACK_SAVE_LIMIT)
        tb_error($sformatf("flow %0d: %0d entries saved by the first job, expected %0d", flow, entries,
                           TRACK_SAVE_LIMIT));
      runs_fill(300, ".");
      submit_next(0, flow, slot, 0, SAVE_CAPACITY);
      tb_drain(50000, "held flow second job");
      save_count($sformatf("flow %0d, second job", flow), flow, entries);
      if (entries != TRACK_SAVE_LIMIT)
        tb_error($sformatf("flow %0d: %0d entries saved by the second job, expected %0d", flow, entries,
                           TRACK_SAVE_LIMIT));
    end
  endtask

  // Time a job of the prepared layout on a started flow, which must leave an entry per rule
  task automatic save_held_job(input string what, input int flow, input int slot, input int segments);
    int job;
    int entries;
    js_segments = segments;
    save_time_job(what, flow, slot, 1, job);
    tb_job_defaults();
    save_count(what, flow, entries);
    if (entries != TRACK_SAVE_LIMIT)
      tb_error($sformatf("%s: %0d entries saved, expected %0d", what, entries, TRACK_SAVE_LIMIT));
  endtask

  // Time jobs on each started flow with the context cached, every one of which leaves an
  // entry per rule for the next
  task automatic save_held_cases();
    int sizes [SAVE_HELD_CASES];
    int places [SAVE_HELD_CASES];
    string layout;
    int flow;
    int case_worst;
    int case_worst_segments;
    int case_total;
    int held_worst;
    string held_worst_what;
    sizes = '{256, 256, 512, 256};
    places = '{HELD_AT_START, HELD_AT_END, HELD_AT_END, HELD_NONE};
    held_worst = 0;
    held_worst_what = "none";
    save_held_start(SAVE_HELD_SLOT, SAVE_HELD_FLOW_BASE, SAVE_HELD_FLOWS);

    // Time each case on its own flow in one to four segments
    for (int c = 0; c < SAVE_HELD_CASES; c++) begin
      flow = SAVE_HELD_FLOW_BASE + c;
      case_worst = 0;
      case_worst_segments = 0;
      case_total = 0;
      for (int segments = 1; segments <= SEGMENTS; segments++) begin
        if (places[c] == HELD_NONE) begin
          runs_fill(sizes[c], ".");
          layout = $sformatf("%0d held entries restored, %0d bytes of '.'", TRACK_SAVE_LIMIT, sizes[c]);
        end else begin
          save_held_fill(sizes[c], places[c] == HELD_AT_END);
          layout = $sformatf("%0d held entries restored, %0d bytes, the %0d first literals at the %s",
                             TRACK_SAVE_LIMIT, sizes[c], TRACK_SAVE_LIMIT, (places[c] == HELD_AT_END) ? "end" : "start");
        end
        save_held_job($sformatf("%s, %0d segments", layout, segments), flow, SAVE_HELD_SLOT, segments);
        case_total += save_last_latency;
        if (save_last_latency > case_worst) begin
          case_worst = save_last_latency;
          case_worst_segments = segments;
        end
      end
      perf_report($sformatf("completion latency, %s, worst of 1 to %0d segments (%0d)", layout, SEGMENTS,
                            case_worst_segments), real'(case_worst), "cycles", "at most 96");
      perf_report($sformatf("completion latency, %s, mean of 1 to %0d segments", layout, SEGMENTS),
                  real'(case_total) / SEGMENTS, "cycles", "none");
      if (case_worst > held_worst) begin
        held_worst = case_worst;
        held_worst_what = layout;
      end
    end
    perf_report($sformatf("completion latency with held entries, worst (%s)", held_worst_what), real'(held_worst),
                "cycles", "at most 96");
  endtask

  // Jobs of '.' queued on every lane behind a job that restores and saves an entry per
  // rule. All of them are placed before the doorbell, so the lane choice gives each lane
  // one held job first and then one of the queued jobs.
  task automatic save_queue_cases();
    int sizes [SAVE_QUEUE_SIZES];
    int held_jobs [LANES];
    int queued_jobs [LANES];
    longint signed latency;
    string what;
    string line;
    int queued_worst;
    int queued_worst_size;
    int held_worst;
    sizes = '{64, 128, 256};
    queued_worst = 0;
    queued_worst_size = 0;
    held_worst = 0;

    // Start the flows of the queued jobs
    for (int f = 0; f < LANES; f++) begin
      runs_fill(64, ".");
      submit_next(0, SAVE_QUEUE_FLOW_BASE + f, SAVE_HELD_SLOT, 1, SAVE_CAPACITY);
    end
    tb_drain(50000, "queued flow start jobs");

    for (int s = 0; s < SAVE_QUEUE_SIZES; s++) begin
      what = $sformatf("%0d bytes of '.' queued behind %0d held entries restored", sizes[s], TRACK_SAVE_LIMIT);

      // Place a held job for every lane, then a queued job for every lane
      perf_counters_clear();
      tb_hold_doorbell = 1;
      for (int lane = 0; lane < LANES; lane++) begin
        save_held_fill(256, 1);
        submit_next(0, SAVE_HELD_FLOW_BASE + lane, SAVE_HELD_SLOT, 0, SAVE_CAPACITY);
        held_jobs[lane] = int'((tb_job_serial - 1) % JOBS);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        runs_fill(sizes[s], ".");
        submit_next(0, SAVE_QUEUE_FLOW_BASE + lane, SAVE_HELD_SLOT, 0, SAVE_CAPACITY);
        queued_jobs[lane] = int'((tb_job_serial - 1) % JOBS);
      end
      tb_hold_doorbell = 0;
      tb_doorbells();
      tb_drain(100000, what);
      perf_counters_read(what);
      for (int lane = 0; lane < LANES; lane++)
        if (lane_state_cycles(lane, LS_SCAN) == 0) tb_error($sformatf("%s: lane %0d scanned no job", what, lane));

      // Time both jobs of every lane
      for (int k = 0; k < LANES; k++) begin
        latency_of(held_jobs[k], latency);
        line = $sformatf("%s, pair %0d: held job %0d bytes, status 0x%04h, record write address +%0d", what, k,
                         job_len[held_jobs[k]], job_status[held_jobs[k]], latency);
        if (latency > held_worst) held_worst = int'(latency);
        if (latency > LATENCY_TARGET) save_misses++;
        if (latency > LATENCY_TARGET)
          tb_error($sformatf("completion latency of %0d cycles for the held job of pair %0d, %s, above %0d", latency,
                             k, what, LATENCY_TARGET));
        latency_of(queued_jobs[k], latency);
        line = {line, $sformatf(", queued job status 0x%04h, record write address +%0d", job_status[queued_jobs[k]],
                                latency)};
        if (latency > LATENCY_TARGET) line = {line, ", above the target"};
        tb_note(line);
        if (latency > queued_worst) begin
          queued_worst = int'(latency);
          queued_worst_size = sizes[s];
        end
        if (latency > LATENCY_TARGET) save_misses++;
        if (latency > LATENCY_TARGET)
          tb_error($sformatf("completion latency of %0d cycles for the queued job of pair %0d, %s, above %0d",
                             latency, k, what, LATENCY_TARGET));
        if (job_status[queued_jobs[k]] != 16'h0)
          tb_error($sformatf("%s: queued job of pair %0d has status 0x%04h", what, k, job_status[queued_jobs[k]]));
      end
    end
    perf_report($sformatf("completion latency, jobs of '.' queued behind %0d held entries restored, worst (%0d bytes)",
                          TRACK_SAVE_LIMIT, queued_worst_size), real'(queued_worst), "cycles", "at most 96");
    perf_report("completion latency, held jobs with a job queued behind them, worst", real'(held_worst), "cycles",
                "at most 96");
    if (held_worst > save_worst) begin
      save_worst = held_worst;
      save_worst_what = "a held job with a job queued behind it";
    end
    if (queued_worst > save_worst) begin
      save_worst = queued_worst;
      save_worst_what = "a job queued behind held entries";
    end
  endtask

  // Four draws of the first literals, each in a slot of its own with its own warm-up and
  // flows. Jobs of 256 bytes with the first literals at the end and at the start run in
  // one to four segments.
  task automatic save_draw_cases();
    string layout;
    int slot;
    int flow_base;
    int draw_worst;
    int draws_worst;
    string draws_worst_what;
    draws_worst = 0;
    draws_worst_what = "none";
    for (int draw = 0; draw < SAVE_DRAWS; draw++) begin
      slot = SAVE_DRAW_SLOT + draw;
      flow_base = SAVE_DRAW_FLOW_BASE + SAVE_HELD_FLOWS * draw;
      save_heads_draw();
      tb_note($sformatf("draw %0d: first literals %s in slot %0d", draw, save_heads_list(), slot));
      save_load_held(slot);
      save_held_warm_up(slot, SAVE_DRAW_WARM_FLOW_BASE + LATENCY_FLOWS * draw);
      save_held_start(slot, flow_base, SAVE_HELD_FLOWS);
      for (int place = HELD_AT_END; place >= HELD_AT_START; place--) begin
        layout = $sformatf("draw %0d, %0d held entries restored, 256 bytes, the %0d first literals at the %s", draw,
                           TRACK_SAVE_LIMIT, TRACK_SAVE_LIMIT, (place == HELD_AT_END) ? "end" : "start");
        draw_worst = 0;
        for (int segments = 1; segments <= SEGMENTS; segments++) begin
          save_held_fill(256, place == HELD_AT_END);
          save_held_job($sformatf("%s, %0d segments", layout, segments), flow_base + segments - 1, slot, segments);
          if (save_last_latency > draw_worst) draw_worst = save_last_latency;
        end
        perf_report($sformatf("completion latency, %s, worst of 1 to %0d segments", layout, SEGMENTS),
                    real'(draw_worst), "cycles", "at most 96");
        if (draw_worst > draws_worst) begin
          draws_worst = draw_worst;
          draws_worst_what = layout;
        end
      end
    end
    perf_report($sformatf("completion latency with drawn first literals, worst (%s)", draws_worst_what),
                real'(draws_worst), "cycles", "at most 96");
  endtask

  // Put both slots' tables in every lane
  task automatic save_warm_up();
    tb_note($sformatf("warm-up: a job of 1,500 bytes on each of %0d flows of each slot", LATENCY_FLOWS));
    perf_counters_clear();
    tb_hold_doorbell = 1;
    for (int f = 0; f < 2 * LATENCY_FLOWS; f++) begin
      runs_fill(1500, ".");
      submit_next(0, SAVE_WARM_FLOW_BASE + f, f % 2, 1, SAVE_CAPACITY);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    tb_drain(400000, "warm-up jobs");
    perf_counters_read("warm-up");
    for (int lane = 0; lane < LANES; lane++)
      if (lane_state_cycles(lane, LS_SCAN) == 0)
        tb_error($sformatf("lane %0d scanned no warm-up job, so it may lack the slots' tables", lane));
  endtask

  // Push every context out of the cache with jobs of other flows, then write them back
  task automatic save_evict();
    logic [31:0] data;
    int filler;
    tb_note($sformatf("pushing the contexts out with %0d jobs of other flows", 3 * CTX_CACHE_ENTRIES));
    for (int f = 0; f < 3 * CTX_CACHE_ENTRIES; f++) begin
      runs_fill(64, ".");
      tb_submit(f % 2, 32'(SAVE_EVICT_FLOW_BASE + f), 0, tb_slot_epoch[0], 1, 32'd0, 4, filler);
    end
    tb_drain(1000000, "jobs that push the contexts out");
    reg_write(REG_CTX_CMD, CTX_CMD_FLUSH);
    reg_poll(REG_STATUS, 32'h5, 32'h1, 50000, "FLUSH done and idle", data);
  endtask

  // Completion latency of jobs that save live or clipped entries, one at a time on an idle lane
  task automatic test_perf_latency_save();
    int live_counts [5];
    int live_sizes [3];
    bit live_at_end [3];
    int windows [3];
    int distances [3];
    int sizes [2];
    int flow;
    int live_jobs;
    tb_cycle_limit = 4000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.commit_on_b = 0;
    tb_init(2, 5);
    live_counts = '{0, 1, TRACK_SAVE_LIMIT / 2, TRACK_SAVE_LIMIT, TRACK_SAVE_LIMIT + 1};
    live_sizes = '{256, 1500, 1500};
    live_at_end = '{0, 0, 1};
    windows = '{3, 6, (TRACK_USABLE + SAVE_GROUP - 1) / SAVE_GROUP};
    distances = '{4, 48, 66};
    sizes = '{256, 1500};
    live_jobs = $size(live_sizes) * $size(live_counts);

    tb_note("loading live rules in slot 0 and clipped rules in slot 1");
    save_load_live();
    save_load_clipped();
    save_warm_up();

    // Live entries, context cached
    tb_note("live entries, one job at a time on an idle lane, context cached, reads at 180 cycles");
    flow = SAVE_FLOW_BASE;
    foreach (live_sizes[l])
      foreach (live_counts[c]) begin
        save_start(flow, 0);
        save_live_case(flow, live_counts[c], live_sizes[l], live_at_end[l], 1);
        flow++;
      end

    // Clipped entries, context cached
    tb_note("clipped entries, one job at a time on an idle lane, context cached, reads at 180 cycles");
    foreach (sizes[s])
      foreach (distances[d])
        foreach (windows[w]) begin
          save_start(flow, 1);
          save_clipped_case(flow, windows[w], distances[d], sizes[s], 1);
          flow++;
        end

    // Live and the most clipped entries, contexts pushed out of the cache first
    tb_note("live and clipped entries, one job at a time on an idle lane, contexts not cached");
    for (int f = 0; f < live_jobs + $size(sizes) * $size(distances); f++) save_start(flow + f, (f < live_jobs) ? 0 : 1);
    save_evict();
    foreach (live_sizes[l])
      foreach (live_counts[c]) begin
        save_live_case(flow, live_counts[c], live_sizes[l], live_at_end[l], 0);
        flow++;
      end
    foreach (sizes[s])
      foreach (distances[d]) begin
        save_clipped_case(flow, windows[2], distances[d], sizes[s], 0);
        flow++;
      end

    // Held entries, context cached, writes answered after 4 cycles
    tb_note($sformatf("%0d held entries, one job at a time on an idle lane, context cached, writes at 4 cycles",
                      TRACK_SAVE_LIMIT));
    u_mem.set_latency(PERF_LATENCY, PERF_LATENCY, 4, 4);
    save_heads_fixed();
    save_load_held(SAVE_HELD_SLOT);
    save_held_warm_up(SAVE_HELD_SLOT, SAVE_HELD_WARM_FLOW_BASE);
    save_held_cases();
    tb_note($sformatf("jobs of '.' queued behind jobs with %0d held entries, one pair on every lane", TRACK_SAVE_LIMIT));
    save_queue_cases();
    tb_note($sformatf("%0d draws of %0d five-letter first literals, one job at a time on an idle lane", SAVE_DRAWS,
                      TRACK_SAVE_LIMIT));
    save_draw_cases();

    perf_report($sformatf("completion latency with tracker saves, worst (%s)", save_worst_what), real'(save_worst),
                "cycles", "at most 96");
    tb_note($sformatf("%0d jobs above %0d cycles", save_misses, LATENCY_TARGET));
  endtask
