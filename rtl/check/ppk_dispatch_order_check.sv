// Dispatcher ordering checker

module ppk_dispatch_order_check
  import ppk_pkg::*;
#(
    parameter int unsigned PROMPT = 2,
    parameter int unsigned PROGRESS_BOUND = 2 * RINGS * WINDOW + 8,
    parameter int unsigned WEIGHT_MAX = 3,
    parameter int unsigned WEIGHTED_BOUND = 2 * (1 + (RINGS - 1) * WEIGHT_MAX) * WINDOW + 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input ppk_jring_cfg_t [   RINGS-1:0]         csr_ring_jring_cfg,
    input ppk_cring_cfg_t [   RINGS-1:0]         csr_all_cring_cfg,
    input logic           [   RINGS-1:0]         csr_all_cring_clear,
    input logic                                  ring_dispatch_desc_valid,
    input logic                                  dispatch_ring_desc_ready,
    input ppk_job_t                              ring_dispatch_desc,
    input logic           [   RINGS-1:0]         dispatch_ring_window_pop,
    input logic           [   LANES-1:0]         lane_dispatch_job_ready,
    input ppk_job_t                              dispatch_all_job,
    input logic                                  dma_dispatch_job_ready,
    input logic                                  ctx_dispatch_load_ready,
    input logic                                  dispatch_result_job_valid,
    input logic                                  result_dispatch_job_ready,
    input logic                                  result_dispatch_release_valid,
    input logic           [   TAG_W-1:0]         result_dispatch_release_tag,
    input logic                                  dispatch_csr_idle,
    input logic           [JOB_TAGS-1:0]         tag_busy_q,
    input logic           [JOB_TAGS-1:0][FLOW_W-1:0] tag_flow_q
);

  // A ring holds its window, one job in the read stage and two in the job buffer
  localparam int unsigned SHADOW = WINDOW + 3;
  localparam int unsigned COUNT_W = $clog2(SHADOW + 1) + 1;
  localparam int unsigned RESERVE_W = RING_SIZE_LOG2_MAX + 2;
  localparam int unsigned AGE_W = $clog2(PROMPT + 2);
  localparam int unsigned WAIT_W = $clog2(((WEIGHTED_BOUND > PROGRESS_BOUND) ? WEIGHTED_BOUND :
                                           PROGRESS_BOUND) + 1);

  // Jobs accepted and not dispatched, oldest first
  ppk_job_t [RINGS-1:0][SHADOW-1:0]                shadow_job_q;
  logic     [RINGS-1:0][SHADOW-1:0][       31:0]   shadow_stamp_q;
  logic     [RINGS-1:0][SHADOW-1:0][ WAIT_W-1:0]   shadow_wait_q;
  logic     [RINGS-1:0][SHADOW-1:0][ WAIT_W-1:0]   shadow_weighted_wait_q;
  logic     [RINGS-1:0][COUNT_W-1:0]               shadow_count_q;
  logic     [RINGS-1:0][       31:0]               stamp_q;
  logic     [RINGS-1:0]                            pending_past_q;

  // Jobs between dispatch and release
  logic     [JOB_TAGS-1:0]                         live_q;
  logic     [JOB_TAGS-1:0][RING_W-1:0]             live_ring_q;
  logic     [JOB_TAGS-1:0][FLOW_W-1:0]             live_flow_q;
  logic     [JOB_TAGS-1:0][  31:0]                 live_stamp_q;
  logic     [JOB_TAGS-1:0][ AGE_W-1:0]             live_age_q;

  // Completion entries reserved and not consumed
  logic     [RINGS-1:0][RESERVE_W-1:0]             reserved_q;
  logic     [RINGS-1:0][         15:0]             head_q;
  logic     [RINGS-1:0][RESERVE_W-1:0]             ring_capacity;

  // Dispatch and release lookups
  logic                                            accept;
  logic     [RING_W-1:0]                           accept_ring;
  logic     [RING_W-1:0]                           job_ring;
  logic                                            job_found;
  logic     [COUNT_W-1:0]                          job_position;
  logic                                            job_matches;
  logic                                            job_flow_live;
  logic                                            job_ring_flow_live;
  logic                                            release_oldest;
  logic                                            open;
  logic                                            open_weighted;
  logic     [RINGS-1:0][SHADOW-1:0]                waiting;

  // Tag and lane are given at dispatch, so they are left out of the compare
  function automatic ppk_job_t body(input ppk_job_t job);
    ppk_job_t value;
    value = job;
    value.tag = '0;
    value.lane = '0;
    return value;
  endfunction

  assign accept = ring_dispatch_desc_valid && dispatch_ring_desc_ready;
  assign accept_ring = ring_dispatch_desc.ring;
  assign job_ring = dispatch_all_job.ring;

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_capacity
    assign ring_capacity[ring] =
        (RESERVE_W'(1) << csr_all_cring_cfg[ring].size_log2) - RESERVE_W'(1);
  end

  // Find the oldest waiting job of the dispatched flow in its ring
  always_comb begin
    job_found = 1'b0;
    job_position = '0;
    for (int position = SHADOW - 1; position >= 0; position--) begin
      if ((COUNT_W'(position) < shadow_count_q[job_ring]) &&
          (shadow_job_q[job_ring][position].flow_id == dispatch_all_job.flow_id)) begin
        job_found = 1'b1;
        job_position = COUNT_W'(position);
      end
    end
    job_matches = job_found &&
        (body(shadow_job_q[job_ring][job_position]) == body(dispatch_all_job));
  end

  // Look for jobs of the dispatched flow in flight
  always_comb begin
    job_flow_live = 1'b0;
    job_ring_flow_live = 1'b0;
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      if (live_q[tag] && (live_flow_q[tag] == dispatch_all_job.flow_id)) begin
        job_flow_live = 1'b1;
        if (live_ring_q[tag] == job_ring) begin
          job_ring_flow_live = 1'b1;
        end
      end
    end
  end

  // Check that nothing of the released flow and ring is older than the released job
  always_comb begin
    logic [RING_W-1:0] ring;
    ring = live_ring_q[result_dispatch_release_tag];
    release_oldest = 1'b1;
    for (int position = 0; position < SHADOW; position++) begin
      if ((COUNT_W'(position) < shadow_count_q[ring]) &&
          (shadow_job_q[ring][position].flow_id == live_flow_q[result_dispatch_release_tag]) &&
          (shadow_stamp_q[ring][position] < live_stamp_q[result_dispatch_release_tag])) begin
        release_oldest = 1'b0;
      end
    end
  end

  // Decide whether the environment lets the dispatcher run freely, with weights of at most one
  // or at most WEIGHT_MAX
  always_comb begin
    open_weighted = (lane_dispatch_job_ready == '1) && dma_dispatch_job_ready &&
        ctx_dispatch_load_ready && result_dispatch_job_ready;
    open = 1'b1;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (reserved_q[ring] >= ring_capacity[ring]) begin
        open_weighted = 1'b0;
      end
      if (csr_ring_jring_cfg[ring].weight > 8'(WEIGHT_MAX)) begin
        open_weighted = 1'b0;
      end
      if (csr_ring_jring_cfg[ring].weight > 8'd1) begin
        open = 1'b0;
      end
    end
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      if (live_q[tag] && (live_age_q[tag] > AGE_W'(PROMPT))) begin
        open_weighted = 1'b0;
      end
    end
    open = open && open_weighted;
  end

  // Mark the jobs the checker sees as eligible
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      for (int position = 0; position < SHADOW; position++) begin
        logic older_same_flow;
        logic flow_live;
        older_same_flow = 1'b0;
        flow_live = 1'b0;
        for (int older = 0; older < position; older++) begin
          if (shadow_job_q[ring][older].flow_id == shadow_job_q[ring][position].flow_id) begin
            older_same_flow = 1'b1;
          end
        end
        for (int tag = 0; tag < JOB_TAGS; tag++) begin
          if (live_q[tag] && (live_flow_q[tag] == shadow_job_q[ring][position].flow_id)) begin
            flow_live = 1'b1;
          end
        end
        waiting[ring][position] = (COUNT_W'(position) < shadow_count_q[ring]) &&
            !older_same_flow && !flow_live;
      end
    end
  end

  // Follow every job from acceptance to release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_stamp_q <= '0;
      shadow_wait_q <= '0;
      shadow_weighted_wait_q <= '0;
      shadow_count_q <= '0;
      stamp_q <= '0;
      pending_past_q <= '0;
      live_q <= '0;
      live_ring_q <= '0;
      live_flow_q <= '0;
      live_stamp_q <= '0;
      live_age_q <= '0;
      reserved_q <= '0;
      head_q <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        ppk_job_t [SHADOW-1:0]             jobs;
        logic     [SHADOW-1:0][  31:0]     stamps;
        logic     [SHADOW-1:0][WAIT_W-1:0] waits;
        logic     [SHADOW-1:0][WAIT_W-1:0] weighted_waits;
        logic     [COUNT_W-1:0]            count;
        logic     [RESERVE_W-1:0]          consumed;
        jobs = shadow_job_q[ring];
        stamps = shadow_stamp_q[ring];
        waits = shadow_wait_q[ring];
        weighted_waits = shadow_weighted_wait_q[ring];
        count = shadow_count_q[ring];

        // Count the waits, then take out the dispatched job and add the accepted one
        for (int position = 0; position < SHADOW; position++) begin
          if (waiting[ring][position] && open) begin
            if (waits[position] != WAIT_W'(PROGRESS_BOUND)) begin
              waits[position] = waits[position] + 1'b1;
            end
          end else begin
            waits[position] = '0;
          end
          if (waiting[ring][position] && open_weighted) begin
            if (weighted_waits[position] != WAIT_W'(WEIGHTED_BOUND)) begin
              weighted_waits[position] = weighted_waits[position] + 1'b1;
            end
          end else begin
            weighted_waits[position] = '0;
          end
        end
        if (dispatch_result_job_valid && job_found && (job_ring == RING_W'(ring))) begin
          for (int position = 0; position < SHADOW - 1; position++) begin
            if (COUNT_W'(position) >= job_position) begin
              jobs[position] = jobs[position+1];
              stamps[position] = stamps[position+1];
              waits[position] = waits[position+1];
              weighted_waits[position] = weighted_waits[position+1];
            end
          end
          count = count - 1'b1;
        end
        if (accept && (accept_ring == RING_W'(ring)) && (count < COUNT_W'(SHADOW))) begin
          jobs[count] = ring_dispatch_desc;
          stamps[count] = stamp_q[ring];
          waits[count] = '0;
          weighted_waits[count] = '0;
          count = count + 1'b1;
          stamp_q[ring] <= stamp_q[ring] + 1'b1;
        end
        shadow_job_q[ring] <= jobs;
        shadow_stamp_q[ring] <= stamps;
        shadow_wait_q[ring] <= waits;
        shadow_weighted_wait_q[ring] <= weighted_waits;
        shadow_count_q[ring] <= count;
        pending_past_q[ring] <= (shadow_count_q[ring] != '0);

        // Count reservations at the window pop and consumption at head moves
        consumed = RESERVE_W'(16'(csr_all_cring_cfg[ring].head - head_q[ring]) &
                              16'(ring_capacity[ring]));
        head_q[ring] <= csr_all_cring_cfg[ring].head;
        if (csr_all_cring_clear[ring]) begin
          reserved_q[ring] <= '0;
        end else begin
          reserved_q[ring] <= reserved_q[ring] + RESERVE_W'(dispatch_ring_window_pop[ring]) -
              consumed;
        end
      end

      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (live_q[tag] && (live_age_q[tag] <= AGE_W'(PROMPT))) begin
          live_age_q[tag] <= live_age_q[tag] + 1'b1;
        end
      end
      if (result_dispatch_release_valid) begin
        live_q[result_dispatch_release_tag] <= 1'b0;
      end
      if (dispatch_result_job_valid) begin
        live_q[dispatch_all_job.tag] <= 1'b1;
        live_ring_q[dispatch_all_job.tag] <= job_ring;
        live_flow_q[dispatch_all_job.tag] <= dispatch_all_job.flow_id;
        live_stamp_q[dispatch_all_job.tag] <= shadow_stamp_q[job_ring][job_position];
        live_age_q[dispatch_all_job.tag] <= '0;
      end
    end
  end

  // Two jobs of one flow are never in flight at once
  for (genvar first = 0; first < JOB_TAGS; first++) begin : g_first
    for (genvar second = first + 1; second < JOB_TAGS; second++) begin : g_second
      assert property (@(posedge clk) disable iff (!rst_n)
        !(tag_busy_q[first] && tag_busy_q[second] && (tag_flow_q[first] == tag_flow_q[second])))
      else $error("flow held by tags %0d and %0d", first, second);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_result_job_valid |-> !job_flow_live && !live_q[dispatch_all_job.tag])
  else $error("job of flow %0h dispatched while its flow or tag is in flight",
              dispatch_all_job.flow_id);

  // A job leaves as the oldest waiting job of its flow in its ring
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_result_job_valid |-> job_matches)
  else $error("ring %0d dispatched a job of flow %0h out of order", job_ring,
              dispatch_all_job.flow_id);

  // The previous job of the flow in the ring is released first, and releases keep ring order
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_result_job_valid |-> !job_ring_flow_live)
  else $error("ring %0d dispatched flow %0h before its previous job was released", job_ring,
              dispatch_all_job.flow_id);

  assert property (@(posedge clk) disable iff (!rst_n)
    result_dispatch_release_valid |-> live_q[result_dispatch_release_tag] && release_oldest)
  else $error("tag %0d released out of submission order", result_dispatch_release_tag);

  // Every accepted job is dispatched exactly once
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n)
      (accept && (accept_ring == RING_W'(ring))) |->
          (shadow_count_q[ring] < COUNT_W'(SHADOW)) ||
          (dispatch_result_job_valid && (job_ring == RING_W'(ring))))
    else $error("ring %0d holds more jobs than its window", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_csr_idle |-> !pending_past_q[ring])
    else $error("idle reported with jobs of ring %0d waiting", ring);

    // Completion entries reserved stay below the ring size
    assert property (@(posedge clk) disable iff (!rst_n)
      (reserved_q[ring] + RESERVE_W'(dispatch_ring_window_pop[ring])) <= ring_capacity[ring])
    else $error("ring %0d reserved past its completion ring", ring);

    // An eligible job leaves within the progress bound while nothing holds it back
    for (genvar position = 0; position < SHADOW; position++) begin : g_position
      assert property (@(posedge clk) disable iff (!rst_n)
        shadow_wait_q[ring][position] < WAIT_W'(PROGRESS_BOUND))
      else $error("ring %0d job at %0d waited %0d cycles", ring, position, PROGRESS_BOUND);

      assert property (@(posedge clk) disable iff (!rst_n)
        shadow_weighted_wait_q[ring][position] < WAIT_W'(WEIGHTED_BOUND))
      else $error("ring %0d job at %0d waited %0d cycles with weights up to %0d", ring,
                  position, WEIGHTED_BOUND, WEIGHT_MAX);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) dispatch_result_job_valid |-> job_found)
  else $error("job of flow %0h dispatched but never accepted", dispatch_all_job.flow_id);

endmodule
