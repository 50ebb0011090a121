// Restored tracker entries of queued flows

  localparam int RESTORE_RULES = TRACK_USABLE + 18;
  localparam int RESTORE_GROUPS = (RESTORE_RULES + 7) / 8;
  localparam int RESTORE_FLOWS = 4;
  localparam int RESTORE_JOBS = 3;
  localparam int RESTORE_PAD = 200;

  // Carry at most a job's usable entries, since a job whose ends need more sets OVERFLOW
  // before its save. In the reduced build a context can hold more than that.
  localparam int RESTORE_CARRY = (TRACK_SAVE_LIMIT < TRACK_USABLE) ? TRACK_SAVE_LIMIT : TRACK_USABLE;

  // Make every job long enough for the testbench to queue the next one behind it while it
  // runs. A restored end must then still count at the last new end of its job, which lies
  // up to RESTORE_LENGTH bytes after the carry ends and tail of the job before.
  localparam int RESTORE_LENGTH = 1600;
  localparam int RESTORE_GAP = RESTORE_LENGTH + 6 * TRACK_SAVE_LIMIT + 256;

  // Plan of a round, per flow and job
  int restore_live [RESTORE_FLOWS][RESTORE_JOBS];
  int restore_carry [RESTORE_FLOWS][RESTORE_JOBS];
  int restore_pad [RESTORE_FLOWS][RESTORE_JOBS];
  int restore_tail [RESTORE_FLOWS][RESTORE_JOBS];
  bit restore_end [RESTORE_FLOWS][RESTORE_JOBS];
  bit restore_complete [RESTORE_FLOWS][RESTORE_JOBS];
  int restore_job [RESTORE_FLOWS][RESTORE_JOBS];
  int restore_own [RESTORE_FLOWS][RESTORE_JOBS];
  int restore_expect [RESTORE_FLOWS][RESTORE_JOBS];

  // Rules whose ends a flow's context carries, and the flow's next offset
  bit restore_held [RESTORE_FLOWS][RESTORE_RULES];
  logic [31:0] restore_offset [RESTORE_FLOWS];
  int restore_order [RESTORE_RULES];
  int restore_flow_base = 3300;

  // Draw a count from low to high, taking each bound more often than a uniform draw would
  function automatic int restore_pick(input int low, input int high);
    int draw;
    if (high <= low) return low;
    draw = $urandom_range(7, 0);
    if (draw < 2) return high;
    if (draw == 2) return low;
    return $urandom_range(high, low);
  endfunction

  // Put every rule number in restore_order in random order
  function automatic void restore_shuffle();
    int other;
    int swap;
    for (int r = 0; r < RESTORE_RULES; r++) restore_order[r] = r;
    for (int r = RESTORE_RULES - 1; r > 0; r--) begin
      other = $urandom_range(r, 0);
      swap = restore_order[r];
      restore_order[r] = restore_order[other];
      restore_order[other] = swap;
    end
  endfunction

  function automatic void restore_put(input string text);
    for (int i = 0; i < text.len(); i++) begin
      tb_payload[tb_payload_len] = text[i];
      tb_payload_len++;
    end
  endfunction

  function automatic void restore_dots(input int count);
    for (int i = 0; i < count; i++) begin
      tb_payload[tb_payload_len] = ".";
      tb_payload_len++;
    end
  endfunction

  // Load the rules: an upper-case literal, then zq and a letter per group of 8 rules, in
  // intervals form with no class
  task automatic restore_load();
    ppk_ruleset rs;
    ppk_rule rule;
    ppk_component comp;
    rs = new(32'h2E5E_0002);
    for (int r = 0; r < RESTORE_RULES; r++) begin
      rule = new(r);
      rule.add(tb_comp(LIT_EXACT, track_upper(r), 0, 0));
      comp = tb_comp(LIT_EXACT, $sformatf("zq%c", 8'("a" + r / 8)), 0, RESTORE_GAP);
      comp.form = LINK_INTERVAL;
      rule.add(comp);
      rs.add(rule);
    end
    tb_load(0, rs);
  endtask

  // Fill in the restored counts from the plan and draw the live and carry counts that the
  // round left open, given as -1
  function automatic void restore_plan_fill(input int flows, input int jobs);
    for (int j = 0; j < jobs; j++)
      for (int f = 0; f < flows; f++) begin
        restore_own[f][j] = (j == 0) ? 0 : restore_carry[f][j-1];
        if (restore_live[f][j] < 0) restore_live[f][j] = restore_pick(restore_own[f][j], TRACK_USABLE);
        if (restore_live[f][j] < restore_own[f][j]) restore_live[f][j] = restore_own[f][j];
        if (restore_end[f][j]) restore_carry[f][j] = 0;
        else if (restore_carry[f][j] < 0) restore_carry[f][j] = restore_pick(0, RESTORE_CARRY);
      end
  endfunction

  // A random plan: the last job of a flow may end it, the rest carry ends to the next
  function automatic void restore_plan_random(input int flows, input int jobs);
    for (int f = 0; f < flows; f++)
      for (int j = 0; j < jobs; j++) begin
        restore_live[f][j] = -1;
        restore_carry[f][j] = -1;
        restore_pad[f][j] = ($urandom_range(1, 0) == 0) ? 0 : $urandom_range(64, 1);
        restore_tail[f][j] = $urandom_range(16, 0);
        restore_end[f][j] = (j == jobs - 1) && ($urandom_range(2, 0) == 0);
        restore_complete[f][j] = 1;
      end
    restore_plan_fill(flows, jobs);
  endfunction

  // Restored entries of the job queued behind a job, and entries the job before saves
  function automatic int restore_next_restores(input int flows, input int jobs, input int f, input int j);
    if (f + 1 < flows) return restore_own[f+1][j];
    if (j + 1 < jobs) return restore_own[0][j+1];
    return 0;
  endfunction

  function automatic int restore_before_saves(input int flows, input int f, input int j);
    if (f > 0) return restore_carry[f-1][j];
    if (j > 0) return restore_carry[flows-1][j-1];
    return 0;
  endfunction

  // Build and submit one job: completions of some groups of the restored ends, padding, new
  // ends up to the planned live entries, then unless the job ends its flow, enough '.' for
  // every entry to be freed, the carry ends and the tail. A job that ends its flow keeps its
  // new ends live to its last bytes and starts with '.' up to RESTORE_LENGTH instead.
  task automatic restore_submit(input int round, input int flow_index, input int j);
    bit in_group;
    bit done [RESTORE_GROUPS];
    int completions;
    int new_ends;
    int lead;
    int taken;
    int job;
    int flags;
    ppk_ref_job_result expected;
    tb_payload_len = 0;
    restore_expect[flow_index][j] = 0;
    new_ends = restore_live[flow_index][j] - restore_own[flow_index][j];

    // Choose about half of the groups that hold a restored end to complete
    completions = 0;
    for (int g = 0; g < RESTORE_GROUPS; g++) begin
      in_group = 0;
      for (int r = 8 * g; r < 8 * g + 8 && r < RESTORE_RULES; r++)
        if (restore_held[flow_index][r]) in_group = 1;
      done[g] = restore_complete[flow_index][j] && in_group && $urandom_range(1, 0) == 1;
      if (done[g]) completions++;
    end
    for (int r = 0; r < RESTORE_RULES; r++)
      if (restore_held[flow_index][r] && done[r / 8]) restore_expect[flow_index][j]++;

    // Lead a job that ends its flow, then complete the chosen groups
    lead = RESTORE_LENGTH - 4 * completions - restore_pad[flow_index][j] - 6 * new_ends - restore_tail[flow_index][j];
    if (restore_end[flow_index][j] && lead > 0) restore_dots(lead);
    for (int g = 0; g < RESTORE_GROUPS; g++)
      if (done[g]) restore_put($sformatf("zq%c.", 8'("a" + g)));
    restore_dots(restore_pad[flow_index][j]);

    // Open new ends on rules the flow does not hold, so that each takes an entry of its own
    restore_shuffle();
    taken = 0;
    for (int k = 0; k < RESTORE_RULES && taken < new_ends; k++)
      if (!restore_held[flow_index][restore_order[k]]) begin
        restore_put({track_upper(restore_order[k]), "."});
        taken++;
      end

    // Open the carry ends on any rules once every earlier entry is freed
    for (int r = 0; r < RESTORE_RULES; r++) restore_held[flow_index][r] = 0;
    if (!restore_end[flow_index][j]) begin
      restore_dots(RESTORE_GAP + 64);
      restore_shuffle();
      for (int k = 0; k < restore_carry[flow_index][j]; k++) begin
        restore_put({track_upper(restore_order[k]), "."});
        restore_held[flow_index][restore_order[k]] = 1;
      end
    end
    restore_dots(restore_tail[flow_index][j]);

    flags = ((j == 0) ? 1 : 0) | (restore_end[flow_index][j] ? 2 : 0);
    if (j == 0) restore_offset[flow_index] = 32'($urandom_range(5000, 0));
    tb_submit(0, 32'(restore_flow_base + flow_index), 0, tb_slot_epoch[0], flags, restore_offset[flow_index], 32, job);
    restore_offset[flow_index] += 32'(tb_payload_len);
    restore_job[flow_index][j] = job;
    expected = job_expected[job];
    if (expected.num_matches() != restore_expect[flow_index][j])
      tb_error($sformatf("round %0d flow %0d job %0d: the model finds %0d matches where the test planned %0d",
                         round, restore_flow_base + flow_index, j, expected.num_matches(),
                         restore_expect[flow_index][j]));
  endtask

  // Run a planned round with its jobs queued back to back on one lane, the first job of
  // every flow first, and check each job and each saved context
  task automatic restore_round(input int round, input string what, input int flows, input int jobs,
                               output int failures);
    int job;
    int lane;
    int match_total;
    int most_live;
    int most_restored;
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
    logic [31:0] bank_cycles;
    logic [31:0] switch_cycles;
    longint unsigned start;
    ppk_ref_job_result expected;
    failures = 0;
    most_live = 0;
    most_restored = 0;
    for (int f = 0; f < flows; f++)
      for (int j = 0; j < jobs; j++) begin
        if (restore_live[f][j] > most_live) most_live = restore_live[f][j];
        if (restore_own[f][j] > most_restored) most_restored = restore_own[f][j];
      end
    tb_note($sformatf("round %0d, %s: %0d flows of %0d jobs, up to %0d live ends and %0d restored entries", round,
                      what, flows, jobs, most_live, most_restored));

    track_lanes_clear($sformatf("round %0d", round));
    for (int f = 0; f < flows; f++)
      for (int r = 0; r < RESTORE_RULES; r++) restore_held[f][r] = 0;

    // Keep two jobs outstanding, so that the next job waits in the lane that runs the
    // current one. A third ready job would be started on another lane.
    tb_hold_doorbell = 1;
    restore_submit(round, 0, 0);
    restore_submit(round, 1, 0);
    tb_hold_doorbell = 0;
    tb_doorbells();
    for (int k = 2; k < flows * jobs; k++) begin
      start = tb_cycle;
      job = restore_job[(k - 2) % flows][(k - 2) / flows];
      while (job_state[job] == JOB_PENDING && tb_cycle - start < 100000) @(posedge clk);
      restore_submit(round, k % flows, k / flows);
    end
    tb_drain(400000, $sformatf("round %0d", round));
    track_lane_scanned($sformatf("round %0d", round), lane, bank_cycles, switch_cycles);
    if (lane < 0) failures++;
    if (switch_cycles == 0) begin
      tb_error($sformatf("round %0d: no cached switch, so no job's context was restored while the job before it ran",
                         round));
      failures++;
    end

    // Check that every job is clean with every match of the model
    match_total = 0;
    for (int j = 0; j < jobs; j++)
      for (int f = 0; f < flows; f++) begin
        job = restore_job[f][j];
        expected = job_expected[job];
        match_total += job_match_count[job];
        if (job_status[job] != 0 || job_match_count[job] != expected.num_matches()) begin
          tb_error($sformatf({"round %0d flow %0d job %0d: %0d live ends with %0d restored, job before saves %0d, ",
                              "next job restores %0d, status 0x%04h with %0d matches, expected 0x0000 with %0d"},
                             round, restore_flow_base + f, j, restore_live[f][j], restore_own[f][j],
                             restore_before_saves(flows, f, j), restore_next_restores(flows, jobs, f, j),
                             job_status[job], job_match_count[job], expected.num_matches()));
          failures++;
        end
      end

    // Check that each flow's context holds its last job's carry ends
    rows_flush($sformatf("round %0d", round));
    for (int f = 0; f < flows; f++) begin
      if (restore_end[f][jobs-1]) continue;
      rows_header(restore_flow_base + f, valid, loss_valid, slot, epoch, saved, generation, next_offset, loss_offset,
                  flow_id, tail_count);
      if (!valid || loss_valid || saved != restore_carry[f][jobs-1]) begin
        tb_error($sformatf("round %0d flow %0d: context valid %0d with %0d entries and loss %0d, expected valid with %0d",
                           round, restore_flow_base + f, valid, saved, loss_valid, restore_carry[f][jobs-1]));
        failures++;
      end
    end
    tb_note($sformatf("round %0d: %0d jobs on lane %0d, %0d matches, largest cached switch %0d cycles, %0d failures",
                      round, flows * jobs, lane, match_total, switch_cycles, failures));
    restore_flow_base += RESTORE_FLOWS;
  endtask

  // Fixed plan of two flows X and Z of two jobs each, X0 and Z0 carrying to X1 and Z1
  function automatic void restore_plan_pair(input int x_carry, input int z_carry, input int x_live,
                                            input int x_pad, input bit x_complete, input int before_tail);
    for (int f = 0; f < 2; f++)
      for (int j = 0; j < 2; j++) begin
        restore_live[f][j] = -1;
        restore_carry[f][j] = -1;
        restore_pad[f][j] = 0;
        restore_tail[f][j] = 8;
        restore_end[f][j] = 0;
        restore_complete[f][j] = 1;
      end
    restore_carry[0][0] = x_carry;
    restore_carry[1][0] = z_carry;
    restore_tail[1][0] = before_tail;
    restore_live[0][1] = x_live;
    restore_pad[0][1] = x_pad;
    restore_complete[0][1] = x_complete;
    restore_plan_fill(2, 2);
  endfunction

  // Random rounds of two to four flows on one lane, each job of a flow restored while the
  // job of another flow before it runs, and the edge rounds
  task automatic test_restore_random();
    int rounds;
    int flows;
    int jobs;
    int failures;
    int total;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(1, 5);
    tb_note($sformatf("%0d rules of an upper-case literal, then zq and a letter within %0d bytes, with %0d usable entries and saves of %0d",
                      RESTORE_RULES, RESTORE_GAP, TRACK_USABLE, TRACK_SAVE_LIMIT));
    restore_load();
    total = 0;

    // X1 at its usable entries, its peak after the padding, while Z1's restore of a full
    // save waits behind it
    restore_plan_pair(RESTORE_CARRY / 2, RESTORE_CARRY, TRACK_USABLE, RESTORE_PAD, 1, 8);
    restore_round(0, "usable entries beside a full restore", 2, 2, failures);
    total += failures;

    // X1 at its usable entries from its first bytes, while Z0's full save runs
    restore_plan_pair(RESTORE_CARRY / 2, RESTORE_CARRY, TRACK_USABLE, 0, 0, 0);
    restore_round(1, "usable entries while the job before is saved", 2, 2, failures);
    total += failures;

    // The replay shape: 6 live ends while the next job restores 10 entries
    restore_plan_pair(3, (RESTORE_CARRY < 10) ? RESTORE_CARRY : 10, 6, RESTORE_PAD, 1, 8);
    restore_round(2, "6 live ends beside a restore of 10", 2, 2, failures);
    total += failures;

    rounds = 24;
    for (int round = 3; round < 3 + rounds; round++) begin
      flows = $urandom_range(RESTORE_FLOWS, 2);
      jobs = $urandom_range(RESTORE_JOBS, 2);
      restore_plan_random(flows, jobs);
      restore_round(round, "random", flows, jobs, failures);
      total += failures;
    end
    tb_note($sformatf("%0d rounds, %0d failures", 3 + rounds, total));
  endtask
