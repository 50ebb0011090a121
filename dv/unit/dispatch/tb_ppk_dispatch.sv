// Dispatcher unit testbench

module tb_ppk_dispatch;
  import ppk_pkg::*;

  localparam int unsigned MAX_JOBS = 4096;
  localparam int unsigned FLOWS = 256;
  localparam int unsigned LANE_DEPTH = LANE_QUEUE;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  // DUT connections
  logic                        clk;
  logic                        rst_n;
  ppk_jring_cfg_t  [RINGS-1:0] jring_cfg;
  ppk_cring_cfg_t  [RINGS-1:0] cring_cfg;
  logic            [RINGS-1:0] cring_clear;
  logic                        desc_valid;
  logic                        desc_ready;
  ppk_job_t                    desc;
  logic            [RINGS-1:0] window_pop;
  logic            [LANES-1:0] lane_valid;
  logic            [LANES-1:0] lane_ready;
  ppk_lane_banks_t [LANES-1:0] lane_banks;
  ppk_job_t                    job;
  logic                        dma_valid;
  logic                        dma_ready;
  logic                        ctx_valid;
  logic                        ctx_ready;
  logic                        result_valid;
  logic                        result_ready;
  logic                        release_valid;
  logic            [TAG_W-1:0] release_tag;
  logic                        idle;

  // Job records
  int unsigned                 job_count;
  int unsigned                 job_ring           [MAX_JOBS];
  int unsigned                 job_flow           [MAX_JOBS];
  logic                        job_malformed      [MAX_JOBS];
  int unsigned                 job_seq            [MAX_JOBS];
  int unsigned                 job_state          [MAX_JOBS];
  logic                        job_hold           [MAX_JOBS];
  int unsigned                 job_dispatch_cycle [MAX_JOBS];
  int unsigned                 job_release_cycle  [MAX_JOBS];

  // Submission queues per ring
  int unsigned                 pend_job           [   RINGS] [MAX_JOBS];
  int unsigned                 pend_head          [   RINGS];
  int unsigned                 pend_tail          [   RINGS];
  int unsigned                 credit             [   RINGS];
  logic                        driving;
  int unsigned                 driving_job;

  // Ordering state
  int unsigned                 submit_seq         [   RINGS] [   FLOWS];
  int unsigned                 dispatch_seq       [   RINGS] [   FLOWS];
  int unsigned                 release_seq        [   RINGS] [   FLOWS];
  logic                        flow_in_flight     [   FLOWS];

  // Tags, lanes and completion rings
  logic                        tag_used           [JOB_TAGS];
  int unsigned                 tag_job            [JOB_TAGS];
  int unsigned                 tag_lane           [JOB_TAGS];
  int unsigned                 tag_lane_done      [JOB_TAGS];
  int unsigned                 tag_release_due    [JOB_TAGS];
  int unsigned                 lane_jobs          [   LANES];
  int unsigned                 ring_dispatched    [   RINGS];
  int unsigned                 ring_written       [   RINGS];
  int unsigned                 ring_consumed      [   RINGS];
  int unsigned                 ring_dispatch_total[   RINGS];

  // Ring configuration
  logic            [      7:0] ring_weight        [   RINGS];
  logic            [      4:0] ring_size          [   RINGS];
  logic            [     15:0] ring_head          [   RINGS];

  // Knobs
  int unsigned                 lane_ready_percent;
  int unsigned                 port_ready_percent;
  int unsigned                 lane_time_min;
  int unsigned                 lane_time_max;
  int unsigned                 release_time_min;
  int unsigned                 release_time_max;
  int unsigned                 consume_percent;
  logic                        lanes_blocked;
  logic                        consume_stopped;

  // Results
  int unsigned                 cycle;
  int unsigned                 errors;
  int unsigned                 passed;
  int unsigned                 failed;
  int unsigned                 released_total;
  int unsigned                 dispatched_total;

  // Arbiter tested alone
  localparam int unsigned ARB_N = 4;
  logic            [ARB_N-1:0]      arb_request;
  logic            [ARB_N-1:0][7:0] arb_weight;
  logic                             arb_advance;
  logic            [ARB_N-1:0]      arb_grant;
  int unsigned                      arb_got            [16];
  int unsigned                      arb_expected       [16];

  // Resubmission on completion and the pick log of the share tests
  logic                        resubmit;
  int unsigned                 pick_count;
  int unsigned                 pick_ring          [MAX_JOBS];
  logic            [RINGS-1:0] pick_request       [MAX_JOBS];

  ppk_dispatch u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .csr_ring_jring_cfg           (jring_cfg),
      .csr_all_cring_cfg            (cring_cfg),
      .csr_all_cring_clear          (cring_clear),
      .ring_dispatch_desc_valid     (desc_valid),
      .dispatch_ring_desc_ready     (desc_ready),
      .ring_dispatch_desc           (desc),
      .dispatch_ring_window_pop     (window_pop),
      .dispatch_lane_job_valid      (lane_valid),
      .lane_dispatch_job_ready      (lane_ready),
      .lane_dispatch_banks          (lane_banks),
      .dispatch_all_job             (job),
      .dispatch_dma_job_valid       (dma_valid),
      .dma_dispatch_job_ready       (dma_ready),
      .dispatch_ctx_load_valid      (ctx_valid),
      .ctx_dispatch_load_ready      (ctx_ready),
      .dispatch_result_job_valid    (result_valid),
      .result_dispatch_job_ready    (result_ready),
      .result_dispatch_release_valid(release_valid),
      .result_dispatch_release_tag  (release_tag),
      .dispatch_csr_idle            (idle)
  );

  ppk_wrr_arb #(
      .N       (ARB_N),
      .WEIGHT_W(8)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb_request),
      .weight (arb_weight),
      .advance(arb_advance),
      .grant  (arb_grant)
  );

  // Assemble the configuration; each lane holds slot equal to its index in bank 0
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_cfg
    always_comb begin
      jring_cfg[ring] = '0;
      jring_cfg[ring].weight = ring_weight[ring];
      jring_cfg[ring].enable = 1'b1;
      cring_cfg[ring] = '0;
      cring_cfg[ring].size_log2 = ring_size[ring];
      cring_cfg[ring].head = ring_head[ring];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_banks
    always_comb begin
      lane_banks[lane] = '0;
      lane_banks[lane].valid = 2'b01;
      lane_banks[lane].slot[0] = SLOT_W'(lane);
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [FLOW_W-1:0] flow_id(input int unsigned index);
    return FLOW_W'((index * 4099) + 17);
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned ring_capacity(input int unsigned ring);
    return (1 << ring_size[ring]) - 1;
  endfunction

  task automatic check(input logic condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $display("  error at cycle %0d: %s", cycle, message);
      end
    end
  endtask

  // Clear the testbench state and reset the DUT
  task automatic reset_dut();
    rst_n = 1'b0;
    desc_valid = 1'b0;
    desc = '0;
    release_valid = 1'b0;
    release_tag = '0;
    cring_clear = '0;
    lane_ready = '0;
    dma_ready = 1'b0;
    ctx_ready = 1'b0;
    result_ready = 1'b0;
    driving = 1'b0;
    driving_job = 0;
    job_count = 0;
    released_total = 0;
    dispatched_total = 0;
    errors = 0;
    lane_ready_percent = 100;
    port_ready_percent = 100;
    lane_time_min = 1;
    lane_time_max = 4;
    release_time_min = 1;
    release_time_max = 4;
    consume_percent = 100;
    lanes_blocked = 1'b0;
    consume_stopped = 1'b0;
    resubmit = 1'b0;
    pick_count = 0;
    arb_request = '0;
    arb_weight = '0;
    arb_advance = 1'b0;
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_weight[ring] = 8'd1;
      ring_size[ring] = 5'd4;
      pend_head[ring] = 0;
      pend_tail[ring] = 0;
      credit[ring] = WINDOW;
      ring_dispatched[ring] = 0;
      ring_written[ring] = 0;
      ring_consumed[ring] = 0;
      ring_head[ring] = '0;
      ring_dispatch_total[ring] = 0;
      for (int flow = 0; flow < FLOWS; flow ++) begin
        submit_seq[ring][flow]   = 0;
        dispatch_seq[ring][flow] = 0;
        release_seq[ring][flow]  = 0;
      end
    end
    for (int flow = 0; flow < FLOWS; flow ++) begin
      flow_in_flight[flow] = 1'b0;
    end
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      tag_used[tag] = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_jobs[lane] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Queue a job for submission on its ring
  task automatic submit(input int unsigned ring, input int unsigned flow, input logic malformed,
                        output int unsigned id);
    id = job_count;
    job_count++;
    job_ring[id] = ring;
    job_flow[id] = flow;
    job_malformed[id] = malformed;
    job_seq[id] = submit_seq[ring][flow];
    submit_seq[ring][flow]++;
    job_state[id] = 1;
    job_hold[id] = 1'b0;
    job_dispatch_cycle[id] = NEVER;
    job_release_cycle[id] = NEVER;
    pend_job[ring][pend_tail[ring]] = id;
    pend_tail[ring]++;
  endtask

  function automatic ppk_job_t make_desc(input int unsigned id);
    ppk_job_t value;
    value = '0;
    value.ring = RING_W'(job_ring[id]);
    value.cookie = 64'(id) | 64'hA5A5_0000_0000_0000;
    value.flow_id = flow_id(job_flow[id]);
    value.malformed = job_malformed[id];
    if (job_malformed[id]) begin
      value.reason = REASON_SLOT;
    end
    value.slot = SLOT_W'(id % SLOTS);
    value.epoch = 8'(id);
    value.stream_offset = 32'(id * 1500);
    value.length = LEN_W'(1500);
    return value;
  endfunction

  // Drive inputs after the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      // Readies, independent of every valid
      for (int lane = 0; lane < LANES; lane++) begin
        lane_ready[lane] = !lanes_blocked && (lane_jobs[lane] < LANE_DEPTH) &&
            chance(lane_ready_percent);
      end
      dma_ready = chance(port_ready_percent);
      ctx_ready = chance(port_ready_percent);
      result_ready = chance(port_ready_percent);

      // Submit descriptors within the window credits
      if (!driving) begin
        int unsigned start;
        start = $urandom % RINGS;
        for (int step = 0; step < RINGS; step++) begin
          int unsigned ring;
          ring = (start + step) % RINGS;
          if (!driving && (pend_head[ring] != pend_tail[ring]) && (credit[ring] != 0)) begin
            driving = 1'b1;
            driving_job = pend_job[ring][pend_head[ring]];
            pend_head[ring]++;
            credit[ring]--;
          end
        end
      end
      desc_valid = driving;
      desc = driving ? make_desc(driving_job) : '0;

      // Lanes finish jobs
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (tag_used[tag] && (tag_lane_done[tag] != NEVER) && (cycle >= tag_lane_done[tag])) begin
          lane_jobs[tag_lane[tag]]--;
          tag_lane_done[tag] = NEVER;
        end
      end

      // Release at most one job a cycle
      release_valid = 1'b0;
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (!release_valid && tag_used[tag] && (tag_lane_done[tag] == NEVER) &&
            (cycle >= tag_release_due[tag]) && !job_hold[tag_job[tag]]) begin
          release_valid = 1'b1;
          release_tag   = TAG_W'(tag);
        end
      end

      // Software consumes completion records
      for (int ring = 0; ring < RINGS; ring++) begin
        if (!consume_stopped && (ring_consumed[ring] < ring_written[ring]) && chance(
                consume_percent
            )) begin
          ring_consumed[ring]++;
        end
        ring_head[ring] = 16'(ring_consumed[ring]) & 16'(ring_capacity(ring));
      end
    end
  end

  // Monitor at the rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      if (desc_valid && desc_ready) begin
        driving = 1'b0;
      end

      // Log each pick with the rings that requested it
      if (u_dut.pick && (pick_count < MAX_JOBS)) begin
        for (int ring = 0; ring < RINGS; ring++) begin
          if (u_dut.grant[ring]) begin
            pick_ring[pick_count] = ring;
          end
        end
        pick_request[pick_count] = u_dut.request;
        pick_count++;
      end

      for (int ring = 0; ring < RINGS; ring++) begin
        if (window_pop[ring]) begin
          credit[ring]++;
          check(credit[ring] <= WINDOW, "window credit above the window size");
        end
      end

      // A dispatch
      if (result_valid) begin
        int unsigned id;
        int unsigned ring;
        int unsigned flow;
        int unsigned tag;
        id  = int'(job.cookie[31:0]);
        tag = int'(job.tag);
        check(job.cookie[63:32] == 32'hA5A5_0000, "cookie corrupted");
        check(id < job_count, "unknown job dispatched");
        if (id < job_count) begin
          ring = job_ring[id];
          flow = job_flow[id];
          check(job_state[id] == 1, "job dispatched twice or never submitted");
          check(job.ring == RING_W'(ring), "ring changed");
          check(job.flow_id == flow_id(flow), "flow changed");
          check(job.malformed == job_malformed[id], "malformed flag changed");
          check(job.stream_offset == 32'(id * 1500), "stream offset changed");
          check(dispatch_seq[ring][flow] == job_seq[id], "flow dispatched out of order");
          check(!flow_in_flight[flow], "two jobs of one flow in flight");
          check(!tag_used[tag], "tag reused while in use");
          check(dma_valid == !job_malformed[id], "DMA valid wrong for the job kind");
          check(ctx_valid == !job_malformed[id], "context valid wrong for the job kind");
          check((lane_valid != '0) == !job_malformed[id], "lane valid wrong for the job kind");
          if (!job_malformed[id]) begin
            check(lane_valid == (LANES'(1) << job.lane), "lane valid and lane field differ");
            check(lane_ready[job.lane] && dma_ready && ctx_ready && result_ready,
                  "fork without every ready");
          end
          dispatch_seq[ring][flow]++;
          flow_in_flight[flow] = 1'b1;
          job_state[id] = 2;
          job_dispatch_cycle[id] = cycle;
          tag_used[tag] = 1'b1;
          tag_job[tag] = id;
          tag_lane[tag] = int'(job.lane);
          if (job_malformed[id]) begin
            tag_lane_done[tag]   = NEVER;
            tag_release_due[tag] = cycle + random_range(release_time_min, release_time_max);
          end else begin
            lane_jobs[job.lane]++;
            tag_lane_done[tag] = cycle + random_range(lane_time_min, lane_time_max);
            tag_release_due[tag] = tag_lane_done[tag] +
                random_range(release_time_min, release_time_max);
          end
          ring_dispatched[ring]++;
          ring_dispatch_total[ring]++;
          dispatched_total++;
          check(ring_dispatched[ring] - ring_consumed[ring] <= ring_capacity(ring),
                "completion ring overfilled");
        end
      end

      // A release
      if (release_valid) begin
        int unsigned tag;
        int unsigned id;
        tag = int'(release_tag);
        check(tag_used[tag], "release of a free tag");
        if (tag_used[tag]) begin
          id = tag_job[tag];
          check(release_seq[job_ring[id]][job_flow[id]] == job_seq[id],
                "flow completed out of order");
          release_seq[job_ring[id]][job_flow[id]]++;
          flow_in_flight[job_flow[id]] = 1'b0;
          job_state[id] = 3;
          job_release_cycle[id] = cycle;
          tag_used[tag] = 1'b0;
          ring_written[job_ring[id]]++;
          released_total++;
          if (resubmit) begin
            int unsigned next;
            submit(job_ring[id], job_flow[id], 1'b0, next);
          end
        end
      end
    end
  end

  // Run until every job has completed
  task automatic run_to_end(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((released_total < job_count) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    check(released_total == job_count, $sformatf(
          "only %0d of %0d jobs completed", released_total, job_count));
    repeat (4) @(posedge clk);
    check(idle, "not idle after the last job");
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d jobs, %0d cycles)", name, job_count, cycle);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // Many flows on every ring with random readiness and delays
  task automatic test_random(input int unsigned seed_jobs, input int unsigned flows);
    int unsigned id;
    reset_dut();
    $display("test random: %0d jobs over %0d flows on %0d rings", seed_jobs, flows, RINGS);
    lane_ready_percent = 60;
    port_ready_percent = 70;
    lane_time_min = 2;
    lane_time_max = 60;
    release_time_min = 1;
    release_time_max = 30;
    consume_percent = 20;
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_size[ring]   = 5'(random_range(1, 4));
      ring_weight[ring] = 8'(random_range(0, 4));
    end
    for (int index = 0; index < seed_jobs; index++) begin
      submit(random_range(0, RINGS - 1), random_range(0, flows - 1), chance(25), id);
    end
    run_to_end(200000);
    finish_test("random");
  endtask

  // DR-07: a valid job, then a malformed job of its flow, with every lane full
  task automatic test_malformed_behind_full_lanes();
    int unsigned first;
    int unsigned second;
    reset_dut();
    $display("test DR-07: malformed job behind a valid job of its flow, lanes full");
    lanes_blocked = 1'b1;
    submit(3, 7, 1'b0, first);
    submit(3, 7, 1'b1, second);
    repeat (100) @(posedge clk);
    check(job_state[second] == 1, "malformed job dispatched ahead of its flow");
    check(job_state[first] == 1, "valid job dispatched with no lane ready");
    lanes_blocked = 1'b0;
    run_to_end(2000);
    check(job_release_cycle[first] < job_dispatch_cycle[second],
          "malformed job dispatched before the valid job completed");
    finish_test("dr07_malformed_behind_full_lanes");
  endtask

  // A malformed job waits for its flow's job whose release is held back
  task automatic test_malformed_behind_held_release();
    int unsigned first;
    int unsigned second;
    int unsigned other;
    reset_dut();
    $display("test malformed job behind a held release");
    submit(0, 9, 1'b0, first);
    job_hold[first] = 1'b1;
    submit(0, 9, 1'b1, second);
    submit(0, 10, 1'b1, other);
    repeat (200) @(posedge clk);
    check(job_state[first] == 2, "first job not dispatched");
    check(job_state[second] == 1, "malformed job ran while its flow was busy");
    check(job_state[other] == 3, "job of another flow held up");
    job_hold[first] = 1'b0;
    run_to_end(2000);
    check(job_release_cycle[first] < job_dispatch_cycle[second],
          "malformed job overtook the held job");
    finish_test("malformed_behind_held_release");
  endtask

  // One flow on two rings never runs twice at once
  task automatic test_flow_on_two_rings();
    int unsigned id;
    reset_dut();
    $display("test one flow on two rings");
    lane_time_max = 20;
    release_time_max = 20;
    lane_ready_percent = 80;
    for (int index = 0; index < 60; index++) begin
      submit(index % 2 == 0 ? 5 : 11, 42, chance(30), id);
    end
    for (int index = 0; index < 40; index++) begin
      submit(index % 2 == 0 ? 5 : 11, 43 + (index % 3), chance(30), id);
    end
    run_to_end(50000);
    finish_test("flow_on_two_rings");
  endtask

  // Completion ring full: one entry of a two-entry ring may be outstanding
  task automatic test_cring_full();
    int unsigned ids[4];
    int unsigned id;
    reset_dut();
    $display("test completion ring full");
    ring_size[2] = 5'd1;
    consume_stopped = 1'b1;
    for (int index = 0; index < 4; index++) begin
      submit(2, 20 + index, index == 1, id);
      ids[index] = id;
    end
    repeat (200) @(posedge clk);
    check(ring_dispatched[2] == 1, $sformatf(
          "%0d jobs dispatched on a full ring", ring_dispatched[2]));
    consume_stopped = 1'b0;
    consume_percent = 100;
    run_to_end(2000);
    for (int index = 1; index < 4; index++) begin
      check(job_dispatch_cycle[ids[index]] > job_release_cycle[ids[index-1]],
            "job dispatched before an entry was free");
    end
    finish_test("cring_full");
  endtask

  // Weighted round-robin between two busy rings
  task automatic test_weights();
    int unsigned id;
    int unsigned first_ring;
    int unsigned total;
    reset_dut();
    $display("test weighted round-robin, weights 3 and 1");

    // Hold the fork to about half the feed rate, so that both windows stay full and the
    // arbiter, not the descriptor feed, sets the shares
    port_ready_percent = 50;
    ring_weight[4] = 8'd3;
    ring_weight[9] = 8'd1;
    for (int index = 0; index < 150; index++) begin
      submit(4, index % 100, 1'b0, id);
      submit(9, 100 + (index % 100), 1'b0, id);
    end
    while (dispatched_total < 120) begin
      @(posedge clk);
    end
    first_ring = ring_dispatch_total[4];
    total = ring_dispatch_total[4] + ring_dispatch_total[9];
    $display("  ring 4 took %0d of %0d dispatches", first_ring, total);
    check((first_ring * 100 >= total * 70) && (first_ring * 100 <= total * 80),
          "dispatch shares do not follow the weights");
    run_to_end(20000);
    finish_test("weights");
  endtask

  // Two rings that always have work share the picks by weight: 16 flows each, one short job
  // per flow at a time, the next one submitted when it completes
  task automatic test_weight_shares(input int unsigned first_weight,
                                    input int unsigned second_weight);
    int unsigned id;
    int unsigned weights[2];
    int unsigned picks[2];
    int unsigned passed_over[2];
    int unsigned longest[2];
    int unsigned total;
    int unsigned first;
    reset_dut();
    $display("test weight shares of two busy rings, weights %0d and %0d", first_weight,
             second_weight);
    weights[0] = (first_weight == 0) ? 1 : first_weight;
    weights[1] = (second_weight == 0) ? 1 : second_weight;
    ring_weight[0] = 8'(first_weight);
    ring_weight[1] = 8'(second_weight);
    ring_size[0] = 5'd8;
    ring_size[1] = 5'd8;
    lane_time_min = 8;
    lane_time_max = 10;
    release_time_min = 1;
    release_time_max = 4;
    resubmit = 1'b1;
    for (int flow = 0; flow < 16; flow++) begin
      submit(0, flow, 1'b0, id);
      submit(1, 16 + flow, 1'b0, id);
    end
    total = 96;
    first = MAX_JOBS;
    while ((first == MAX_JOBS) || (pick_count < first + total)) begin
      @(posedge clk);
      if ((first == MAX_JOBS) && (pick_count != 0) &&
          (pick_request[pick_count-1][1:0] == 2'b11)) begin
        first = pick_count - 1;
      end
    end
    resubmit = 1'b0;

    // Count the shares from the first pick that both rings requested, and how many picks in a
    // row passed over a requesting ring
    for (int ring = 0; ring < 2; ring++) begin
      picks[ring] = 0;
      passed_over[ring] = 0;
      longest[ring] = 0;
    end
    for (int pick = first; pick < first + total; pick++) begin
      picks[pick_ring[pick]]++;
      for (int ring = 0; ring < 2; ring++) begin
        if (pick_ring[pick] == ring) begin
          passed_over[ring] = 0;
        end else if (pick_request[pick][ring]) begin
          passed_over[ring]++;
          if (passed_over[ring] > longest[ring]) begin
            longest[ring] = passed_over[ring];
          end
        end else begin
          passed_over[ring] = 0;
        end
      end
    end
    $display("  ring 0 took %0d and ring 1 %0d of %0d picks from pick %0d", picks[0], picks[1],
             total, first);
    $display("  passed over at most %0d and %0d picks in a row", longest[0], longest[1]);
    check((picks[1] * (weights[0] + weights[1]) * 100 >= total * weights[1] * 85) &&
          (picks[1] * (weights[0] + weights[1]) * 100 <= total * weights[1] * 115),
          "pick shares do not follow the weights");
    check(longest[0] <= weights[1], "ring 0 passed over past ring 1's weight");
    check(longest[1] <= weights[0], "ring 1 passed over past ring 0's weight");
    run_to_end(20000);
    finish_test($sformatf("weight_shares_%0d_%0d", first_weight, second_weight));
  endtask

  // Drive the arbiter alone for one cycle and return the grant taken, or -1
  task automatic arbiter_cycle(input logic [ARB_N-1:0] request, input logic advance,
                               output int taken);
    @(negedge clk);
    arb_request = request;
    arb_advance = advance;
    #1;
    taken = -1;
    if (advance) begin
      for (int index = 0; index < ARB_N; index++) begin
        if (arb_grant[index]) begin
          taken = index;
        end
      end
    end
  endtask

  // Compare the grants of an arbiter case with the expected order
  task automatic arbiter_order(input string name, input int unsigned count);
    string text;
    logic  same;
    text = "";
    same = 1'b1;
    for (int index = 0; index < count; index++) begin
      text = $sformatf("%s %0d", text, arb_got[index]);
      if (arb_got[index] != arb_expected[index]) begin
        same = 1'b0;
      end
    end
    $display("  %s grants:%s", name, text);
    check(same, $sformatf("%s grants out of weight order", name));
  endtask

  // A requester taking over from one that stopped requesting in that cycle gets its weight
  // in a row: three requesters, weights 3, 3 and 1, two grants wanted each, a grant every
  // other cycle and each request seen one cycle late, as in the ring fetch
  task automatic test_arbiter_handover();
    int unsigned left[ARB_N];
    int          last_grant[ARB_N];
    int unsigned count;
    int          taken;
    logic [ARB_N-1:0] request;
    reset_dut();
    $display("test arbiter handover, weights 3, 3 and 1");
    arb_weight[0] = 8'd3;
    arb_weight[1] = 8'd3;
    arb_weight[2] = 8'd1;
    for (int index = 0; index < ARB_N; index++) begin
      left[index] = (index < 3) ? 2 : 0;
      last_grant[index] = -10;
    end
    for (int index = 0; index < 16; index++) begin
      arb_got[index] = 0;
      arb_expected[index] = (index < 6) ? index / 2 : 0;
    end
    count = 0;
    for (int step = 0; step < 40; step++) begin
      for (int index = 0; index < ARB_N; index++) begin
        request[index] = (left[index] != 0) || (last_grant[index] == step - 1);
      end
      arbiter_cycle(request, step % 2 == 0, taken);
      if (taken >= 0) begin
        check(left[taken] != 0, $sformatf("grant to requester %0d with nothing left", taken));
        if ((left[taken] != 0) && (count < 16)) begin
          left[taken]--;
          last_grant[taken] = step;
          arb_got[count] = taken;
          count++;
        end
      end
    end
    check(count == 6, $sformatf("%0d grants of 6", count));
    arbiter_order("handover", 6);
    finish_test("arbiter_handover");
  endtask

  // A holder whose request drops for one cycle after each grant keeps its run but no more:
  // weights 2 and 1, a grant every other cycle
  task automatic test_arbiter_gap();
    int          last_grant[ARB_N];
    int unsigned count;
    int          taken;
    logic [ARB_N-1:0] request;
    reset_dut();
    $display("test arbiter with requests that drop after each grant, weights 2 and 1");
    arb_weight[0] = 8'd2;
    arb_weight[1] = 8'd1;
    for (int index = 0; index < ARB_N; index++) begin
      last_grant[index] = -10;
    end
    for (int index = 0; index < 16; index++) begin
      arb_got[index] = 0;
      arb_expected[index] = ((index % 3) == 2) ? 1 : 0;
    end
    count = 0;
    for (int step = 0; (step < 100) && (count < 16); step++) begin
      for (int index = 0; index < ARB_N; index++) begin
        request[index] = (index < 2) && (last_grant[index] != step - 1);
      end
      arbiter_cycle(request, step % 2 == 0, taken);
      if (taken >= 0) begin
        last_grant[taken] = step;
        arb_got[count] = taken;
        count++;
      end
    end
    arbiter_order("gap", 16);
    finish_test("arbiter_gap");
  endtask

  // Random requests, weights and advances: a holder that still requests keeps the grant until
  // its weight is used, and a requester is passed over at most the others' weights in a row
  task automatic test_arbiter_random(input int unsigned steps);
    int unsigned weights[ARB_N];
    int unsigned waits[ARB_N];
    int unsigned bound[ARB_N];
    int          owner;
    int unsigned run;
    int          taken;
    int unsigned takes;
    logic [ARB_N-1:0] request;
    reset_dut();
    $display("test arbiter with random requests and weights 0 to 3");
    owner = -1;
    run = 0;
    takes = 0;
    for (int step = 0; step < steps; step++) begin
      // New weights now and then, between runs
      if ((step % 500) == 0) begin
        @(negedge clk);
        arb_request = '0;
        arb_advance = 1'b0;
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        owner = -1;
        run = 0;
        for (int index = 0; index < ARB_N; index++) begin
          arb_weight[index] = 8'(random_range(0, 3));
          weights[index] = (arb_weight[index] == '0) ? 1 : int'(arb_weight[index]);
          waits[index] = 0;
        end
        for (int index = 0; index < ARB_N; index++) begin
          bound[index] = 0;
          for (int other = 0; other < ARB_N; other++) begin
            if (other != index) begin
              bound[index] += weights[other];
            end
          end
        end
      end
      for (int index = 0; index < ARB_N; index++) begin
        request[index] = chance(70);
      end
      arbiter_cycle(request, chance(60), taken);
      check((arb_grant & ~request) == '0, "grant without a request");
      check((request == '0) || (arb_grant != '0), "no grant with a request");
      if (taken >= 0) begin
        takes++;
        if ((owner >= 0) && request[owner] && (run < weights[owner])) begin
          check(taken == owner, $sformatf("requester %0d lost its run after %0d of %0d grants",
                                          owner, run, weights[owner]));
        end
        if ((taken == owner) && (run < weights[owner])) begin
          run++;
        end else begin
          owner = taken;
          run = 1;
        end
        for (int index = 0; index < ARB_N; index++) begin
          if ((index == taken) || !request[index]) begin
            waits[index] = 0;
          end else begin
            waits[index]++;
            check(waits[index] <= bound[index],
                  $sformatf("requester %0d passed over %0d times in a row", index, waits[index]));
          end
        end
      end
    end
    $display("  %0d grants in %0d cycles", takes, steps);
    finish_test("arbiter_random");
  endtask

  // One job per cycle: every window full of jobs of distinct flows, then every port opened
  task automatic test_rate(input logic weighted);
    int unsigned id;
    int unsigned first;
    int unsigned last;
    int unsigned jobs;
    reset_dut();
    $display("test one job per cycle from full windows%s", weighted ? ", weights 0 to 3" : "");
    if (weighted) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_weight[ring] = 8'(random_range(0, 3));
      end
    end
    jobs = RINGS * WINDOW;
    port_ready_percent = 0;
    for (int index = 0; index < jobs; index++) begin
      submit(index % RINGS, index, index % 2 == 1, id);
    end
    repeat (jobs + 20) @(posedge clk);
    check(dispatched_total == 0, "jobs dispatched with every port closed");
    port_ready_percent = 100;
    while (dispatched_total == 0) begin
      @(posedge clk);
    end
    first = cycle;
    while (dispatched_total < jobs) begin
      @(posedge clk);
    end
    last = cycle;
    $display("  %0d jobs in %0d cycles", jobs, last - first + 1);
    check(last - first + 1 <= jobs + jobs / 8, "fewer than one job per cycle");
    run_to_end(20000);
    finish_test(weighted ? "rate_weighted" : "rate");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    test_malformed_behind_full_lanes();
    test_malformed_behind_held_release();
    test_flow_on_two_rings();
    test_cring_full();
    test_weights();
    test_arbiter_handover();
    test_arbiter_gap();
    test_arbiter_random(20000);
    test_weight_shares(2, 1);
    test_weight_shares(1, 3);
    test_random(1500, 48);
    test_random(1500, 6);
    test_rate(1'b0);
    test_rate(1'b1);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("dispatcher unit test failed");
    end
    $finish;
  end

endmodule
