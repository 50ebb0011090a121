// Job dispatcher

module ppk_dispatch
  import ppk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  ppk_jring_cfg_t  [RINGS-1:0] csr_ring_jring_cfg,
    input  ppk_cring_cfg_t  [RINGS-1:0] csr_all_cring_cfg,
    input  logic            [RINGS-1:0] csr_all_cring_clear,
    input  logic                        ring_dispatch_desc_valid,
    output logic                        dispatch_ring_desc_ready,
    input  ppk_job_t                    ring_dispatch_desc,
    output logic            [RINGS-1:0] dispatch_ring_window_pop,
    output logic            [LANES-1:0] dispatch_lane_job_valid,
    input  logic            [LANES-1:0] lane_dispatch_job_ready,
    input  ppk_lane_banks_t [LANES-1:0] lane_dispatch_banks,
    output ppk_job_t                    dispatch_all_job,
    output logic                        dispatch_dma_job_valid,
    input  logic                        dma_dispatch_job_ready,
    output logic                        dispatch_ctx_load_valid,
    input  logic                        ctx_dispatch_load_ready,
    output logic                        dispatch_result_job_valid,
    input  logic                        result_dispatch_job_ready,
    input  logic                        result_dispatch_release_valid,
    input  logic            [TAG_W-1:0] result_dispatch_release_tag,
    output logic                        dispatch_csr_idle
);

  localparam int unsigned INDEX_W = $clog2(WINDOW);
  localparam int unsigned BODY_DEPTH = RINGS * WINDOW;
  localparam int unsigned BODY_ADDR_W = $clog2(BODY_DEPTH);
  localparam int unsigned JOB_W = $bits(ppk_job_t);
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned BODY_W = ((JOB_W + MACRO_BITS - 1) / MACRO_BITS) * MACRO_BITS;
  localparam int unsigned CRING_INDEX_W = 16;
  localparam int unsigned LANE_COUNT_W = TAG_W + 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned HASH_W = FLOW_W / 2;
  localparam int unsigned ROOM_STEPS = 3;

  // Windows
  logic                                       insert_ready_q;
  logic                                       insert;
  logic     [  RING_W-1:0]                    insert_ring;
  logic                                       insert_busy;
  logic     [   RINGS-1:0][      INDEX_W-1:0] insert_index;
  logic     [   RINGS-1:0]                    window_full;
  logic     [   RINGS-1:0]                    window_empty;
  logic     [   RINGS-1:0]                    candidate_valid;
  logic     [   RINGS-1:0][      INDEX_W-1:0] candidate_index;
  logic     [   RINGS-1:0][       FLOW_W-1:0] candidate_flow;
  logic     [   RINGS-1:0][       HASH_W-1:0] candidate_hash;
  logic     [   RINGS-1:0]                    candidate_conflict;
  logic                                       lane_ready_any;

  // Completion entry reservations
  logic     [   RINGS-1:0][CRING_INDEX_W-1:0] reserve_tail_q;
  logic     [   RINGS-1:0]                    reserve_pending_q;
  logic     [   RINGS-1:0][CRING_INDEX_W-1:0] cring_mask;
  logic     [   RINGS-1:0][   ROOM_STEPS:1]   cring_head_meet;
  logic     [   RINGS-1:0]                    cring_free;
  logic     [   RINGS-1:0]                    cring_free_two;

  // Read by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [   RINGS-1:0][CRING_INDEX_W-1:0] cring_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick
  logic     [   RINGS-1:0]                    request;
  logic     [   RINGS-1:0]                    grant;
  logic     [   RINGS-1:0][              7:0] weight;
  logic                                       pick_allowed;
  logic                                       pick;
  logic     [   RINGS-1:0]                    pick_grant;
  logic     [  RING_W-1:0]                    pick_ring;
  logic     [ INDEX_W-1:0]                    pick_index;
  logic     [  FLOW_W-1:0]                    pick_flow;
  logic     [  HASH_W-1:0]                    pick_hash;
  logic     [   TAG_W-1:0]                    free_tag;
  logic     [JOB_TAGS-1:0]                    free_onehot;
  logic     [   RINGS-1:0]                    window_pop_q;

  // Job tags
  logic     [JOB_TAGS-1:0]                    tag_busy_q;
  logic     [JOB_TAGS-1:0][       FLOW_W-1:0] tag_flow_q;
  logic     [JOB_TAGS-1:0][       LANE_W-1:0] tag_lane_q;
  logic     [JOB_TAGS-1:0]                    tag_lane_job_q;
  logic                                       taken_valid_q;
  logic     [  FLOW_W-1:0]                    taken_flow_q;
  logic                                       freed_valid_q;
  logic     [  FLOW_W-1:0]                    freed_flow_q;
  logic     [   LANES-1:0][ LANE_COUNT_W-1:0] lane_jobs_q;

  // Body read and job stage
  logic     [  BODY_W-1:0]                    body_write_data;
  logic     [  BODY_W-1:0]                    body_read_data;
  logic                                       read_valid_q;
  logic     [   TAG_W-1:0]                    read_tag_q;
  logic                                       read_free;
  ppk_job_t                                   read_job;
  logic                                       job_in_ready;
  logic                                       job_valid;
  ppk_job_t                                   job_q;

  // Fork
  logic     [   LANES-1:0][        BANKS-1:0] bank_match;
  logic     [  LANE_W-1:0]                    chosen_lane;
  logic                                       lane_found;
  logic                                       fire;
  logic                                       idle_q;

  // Only the weights of the job ring configuration and the head and size of the completion
  // ring configuration are used here; the body padding is never read back
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       unused_inputs;
  assign unused_inputs = ^{csr_ring_jring_cfg, csr_all_cring_cfg, body_read_data, window_full};
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept every descriptor; the ring fetch credits keep a place free in its window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_ready_q <= 1'b0;
    end else begin
      insert_ready_q <= 1'b1;
    end
  end

  assign dispatch_ring_desc_ready = insert_ready_q;
  assign insert = ring_dispatch_desc_valid && insert_ready_q;
  assign insert_ring = ring_dispatch_desc.ring;
  assign lane_ready_any = (lane_dispatch_job_ready != '0);

  // Mark a new entry busy when a tag holds its flow
  always_comb begin
    insert_busy = 1'b0;
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      if (tag_busy_q[tag] && (tag_flow_q[tag] == ring_dispatch_desc.flow_id)) begin
        insert_busy = 1'b1;
      end
    end
  end

  // Track completion entries reserved but not consumed
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    assign cring_mask[ring] = CRING_INDEX_W'((17'(1) << csr_all_cring_cfg[ring].size_log2) -
                                             17'(1));
    assign weight[ring] = csr_ring_jring_cfg[ring].weight;

    // Find where the tail would meet the head, one to three entries on
    for (genvar step = 1; step <= ROOM_STEPS; step++) begin : g_step
      assign cring_head_meet[ring][step] = ((((reserve_tail_q[ring] + CRING_INDEX_W'(step)) ^
                                              csr_all_cring_cfg[ring].head) &
                                             cring_mask[ring]) == '0);
    end

    // Count entries reserved and not consumed, the pending one included
    assign cring_outstanding[ring] = (reserve_tail_q[ring] +
                                      CRING_INDEX_W'(reserve_pending_q[ring]) -
                                      csr_all_cring_cfg[ring].head) & cring_mask[ring];

    // Leave room for the pick still pending, then for one or two more entries
    assign cring_free[ring] = reserve_pending_q[ring] ? !cring_head_meet[ring][2] :
        !cring_head_meet[ring][1];
    assign cring_free_two[ring] = reserve_pending_q[ring] ?
        (!cring_head_meet[ring][2] && !cring_head_meet[ring][3]) :
        (!cring_head_meet[ring][1] && !cring_head_meet[ring][2]);

    // Add a pick's entry to the tail in the cycle after it, to keep the grant off the tail's
    // enables. A clear in the pick's cycle drops the entry, as it would have without the delay.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserve_pending_q[ring] <= 1'b0;
      end else begin
        reserve_pending_q[ring] <= pick_grant[ring] && !csr_all_cring_clear[ring];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserve_tail_q[ring] <= '0;
      end else if (csr_all_cring_clear[ring]) begin
        reserve_tail_q[ring] <= '0;
      end else if (reserve_pending_q[ring]) begin
        reserve_tail_q[ring] <= (reserve_tail_q[ring] + 1'b1) & cring_mask[ring];
      end
    end

    ppk_dispatch_window u_window (
        .clk               (clk),
        .rst_n             (rst_n),
        .insert_valid      (insert && (insert_ring == RING_W'(ring))),
        .insert_flow       (ring_dispatch_desc.flow_id),
        .insert_malformed  (ring_dispatch_desc.malformed),
        .insert_busy       (insert_busy),
        .insert_index      (insert_index[ring]),
        .window_full       (window_full[ring]),
        .window_empty      (window_empty[ring]),
        .pick_valid        (pick_grant[ring]),
        .pick_any          (pick),
        .pick_hash         (pick_hash),
        .taken_valid       (taken_valid_q),
        .taken_flow        (taken_flow_q),
        .freed_valid       (freed_valid_q),
        .freed_flow        (freed_flow_q),
        .cring_free        (cring_free[ring]),
        .cring_free_two    (cring_free_two[ring]),
        .lane_ready        (lane_ready_any),
        .candidate_valid   (candidate_valid[ring]),
        .candidate_index   (candidate_index[ring]),
        .candidate_flow    (candidate_flow[ring]),
        .candidate_hash    (candidate_hash[ring]),
        .candidate_conflict(candidate_conflict[ring])
    );
  end

  // Descriptor bodies
  assign body_write_data = BODY_W'(ring_dispatch_desc);

  ppk_ram_1r1w #(
      .WIDTH(BODY_W),
      .DEPTH(BODY_DEPTH)
  ) u_body (
      .clk       (clk),
      .read      (pick),
      .read_addr (BODY_ADDR_W'({pick_ring, pick_index})),
      .read_data (body_read_data),
      .write     (insert),
      .write_addr(BODY_ADDR_W'({insert_ring, insert_index[insert_ring]})),
      .write_data(body_write_data)
  );

  // Pick a ring and its oldest eligible job, one per cycle. A candidate registered in the
  // cycle of the last pick has not seen that pick's flow, so each window flags a candidate of
  // that flow and its ring does not request.
  assign read_free = !read_valid_q || job_in_ready;

  always_comb begin
    free_tag = '0;
    free_onehot = '0;
    for (int tag = JOB_TAGS - 1; tag >= 0; tag--) begin
      if (!tag_busy_q[tag]) begin
        free_tag = TAG_W'(tag);
        free_onehot = JOB_TAGS'(1) << tag;
      end
    end
  end

  assign pick_allowed = read_free && (tag_busy_q != '1);

  assign request = candidate_valid & ~candidate_conflict;

  ppk_wrr_arb #(
      .N       (RINGS),
      .WEIGHT_W(8)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .weight (weight),
      .advance(pick_allowed),
      .grant  (grant)
  );

  assign pick = pick_allowed && (grant != '0);
  assign pick_grant = pick_allowed ? grant : '0;

  always_comb begin
    pick_ring = '0;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (grant[ring]) begin
        pick_ring = RING_W'(ring);
      end
    end
  end

  // Select the picked candidate from the grant itself, to keep the ring number's encoder off
  // the tag table's path
  always_comb begin
    pick_index = '0;
    pick_flow  = '0;
    pick_hash  = '0;
    for (int ring = 0; ring < RINGS; ring++) begin
      pick_index = pick_index | (candidate_index[ring] & {INDEX_W{grant[ring]}});
      pick_flow  = pick_flow | (candidate_flow[ring] & {FLOW_W{grant[ring]}});
      pick_hash  = pick_hash | (candidate_hash[ring] & {HASH_W{grant[ring]}});
    end
  end

  // Tags, flows and lanes in use. The next free tag and the taken flow are written in every
  // cycle, since nothing reads them before a pick marks them, which keeps the pick's fanout
  // off their enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pop_q <= '0;
      tag_busy_q <= '0;
      tag_flow_q <= '0;
      tag_lane_q <= '0;
      tag_lane_job_q <= '0;
      taken_valid_q <= 1'b0;
      taken_flow_q <= '0;
      freed_valid_q <= 1'b0;
      freed_flow_q <= '0;
    end else begin
      window_pop_q  <= pick_grant;
      taken_valid_q <= pick;
      taken_flow_q  <= pick_flow;
      freed_valid_q <= result_dispatch_release_valid;
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (free_onehot[tag]) begin
          tag_flow_q[tag] <= pick_flow;
          tag_lane_job_q[tag] <= 1'b0;
        end
      end
      if (pick) begin
        tag_busy_q[free_tag] <= 1'b1;
      end
      if (result_dispatch_release_valid) begin
        tag_busy_q[result_dispatch_release_tag] <= 1'b0;
        freed_flow_q <= tag_flow_q[result_dispatch_release_tag];
      end
      if (fire) begin
        tag_lane_q[job_q.tag] <= chosen_lane;
        tag_lane_job_q[job_q.tag] <= !job_q.malformed;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_jobs
    logic add;
    logic remove;

    assign add = fire && !job_q.malformed && (chosen_lane == LANE_W'(lane));
    assign remove = result_dispatch_release_valid &&
        tag_lane_job_q[result_dispatch_release_tag] &&
        (tag_lane_q[result_dispatch_release_tag] == LANE_W'(lane));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_jobs_q[lane] <= '0;
      end else if (add != remove) begin
        lane_jobs_q[lane] <= add ? lane_jobs_q[lane] + 1'b1 : lane_jobs_q[lane] - 1'b1;
      end
    end
  end

  // Body read; the read data holds while the job buffer is full, since no pick reads again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_tag_q   <= '0;
    end else begin
      if (pick) begin
        read_valid_q <= 1'b1;
        read_tag_q   <= free_tag;
      end else if (job_in_ready) begin
        read_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    read_job = ppk_job_t'(body_read_data[JOB_W-1:0]);
    read_job.tag = read_tag_q;
  end

  // Buffer two jobs before the fork, so that no fork ready reaches the pick
  ppk_skid #(
      .WIDTH(JOB_W)
  ) u_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q),
      .in_ready (job_in_ready),
      .in_data  (read_job),
      .out_valid(job_valid),
      .out_ready(fire),
      .out_data (job_q)
  );

  // Find the lanes that hold the job's slot
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_banks
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_match[lane][bank] = lane_dispatch_banks[lane].valid[bank] &&
          (lane_dispatch_banks[lane].slot[bank] == job_q.slot);
    end
  end

  // Choose a lane: a ready lane whose banks hold the job's slot avoids a bank fill, and among
  // equal lanes the one with the fewest jobs and then the lowest index is taken
  always_comb begin
    logic                    best_holds;
    logic [LANE_COUNT_W-1:0] best_jobs;
    chosen_lane = '0;
    lane_found  = 1'b0;
    best_holds  = 1'b0;
    best_jobs   = '1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic holds;
      holds = (bank_match[lane] != '0);
      if (lane_dispatch_job_ready[lane] &&
          (!lane_found || (holds && !best_holds) ||
           ((holds == best_holds) && (lane_jobs_q[lane] < best_jobs)))) begin
        chosen_lane = LANE_W'(lane);
        lane_found  = 1'b1;
        best_holds  = holds;
        best_jobs   = lane_jobs_q[lane];
      end
    end
  end

  // Fork: every valid is raised together and only with every ready high
  assign fire = job_valid && result_dispatch_job_ready &&
      (job_q.malformed || (dma_dispatch_job_ready && ctx_dispatch_load_ready && lane_found));

  always_comb begin
    dispatch_all_job = job_q;
    dispatch_all_job.lane = job_q.malformed ? '0 : chosen_lane;
  end

  assign dispatch_result_job_valid = fire;
  assign dispatch_dma_job_valid = fire && !job_q.malformed;
  assign dispatch_ctx_load_valid = fire && !job_q.malformed;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_valid
    assign dispatch_lane_job_valid[lane] = fire && !job_q.malformed &&
        (chosen_lane == LANE_W'(lane));
  end

  assign dispatch_ring_window_pop = window_pop_q;

  // Report idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (window_empty == '1) && (tag_busy_q == '0) && !read_valid_q && !job_valid &&
          !ring_dispatch_desc_valid;
    end
  end

  assign dispatch_csr_idle = idle_q;

endmodule
