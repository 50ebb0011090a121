// Dispatcher ordering proof harness

module ppk_dispatch_formal
  import ppk_pkg::*;
#(
    parameter int unsigned FLOWS = 3,
    parameter int unsigned PROMPT = 2,
`ifdef PPK_WEIGHTED
    parameter int unsigned WEIGHT_MAX = 3,
`else
    parameter int unsigned WEIGHT_MAX = 1,
`endif
    parameter int unsigned PROGRESS_BOUND = 2 * (1 + (RINGS - 1) * WEIGHT_MAX) * WINDOW + 8,
    localparam int unsigned FLOW_INDEX_W = (FLOWS > 1) ? $clog2(FLOWS) : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic           [RINGS-1:0][     7:0] weight,
    input logic           [RINGS-1:0][     1:0] cring_size_log2,
    input logic           [RINGS-1:0]           consume,
    input logic                                 desc_valid,
    input logic           [     RING_W-1:0]     desc_ring,
    input logic           [FLOW_INDEX_W-1:0]    desc_flow,
    input logic                                 desc_malformed,
    input logic                                 mark_first,
    input logic                                 mark_second,
    input logic           [LANES-1:0]           lane_ready,
    input logic                                 dma_ready,
    input logic                                 ctx_ready,
    input logic                                 result_ready,
    input logic                                 release_valid,
    input logic           [      TAG_W-1:0]     release_tag
);

  localparam int unsigned COUNT_W = $clog2(WINDOW + 4) + 1;
  localparam int unsigned CRING_INDEX_W = 16;
  localparam int unsigned AGE_W = $clog2(PROMPT + 1);
  localparam int unsigned WAIT_W = $clog2(PROGRESS_BOUND + 1);

  // Dispatcher ports
  ppk_jring_cfg_t  [   RINGS-1:0] jring_cfg_used;
  ppk_cring_cfg_t  [   RINGS-1:0] cring_cfg;
  ppk_job_t                       desc;
  logic                           desc_ready;
  logic            [   RINGS-1:0] window_pop;
  logic            [   LANES-1:0] lane_valid;
  ppk_lane_banks_t [   LANES-1:0] lane_banks;
  ppk_job_t                       job;
  logic                           dma_valid;
  logic                           ctx_valid;
  logic                           result_valid;
  logic                           idle;

  // Reset sequence
  logic                           init_q = 1'b1;
  logic                           started_q = 1'b0;

  // Completion rings
  logic            [   RINGS-1:0][          1:0] size_q;
  logic            [   RINGS-1:0][          2:0] head_q;
  logic            [   RINGS-1:0][          2:0] mask;
  logic            [   RINGS-1:0][  COUNT_W-1:0] reserved_q;
  logic            [   RINGS-1:0][  COUNT_W-1:0] unread_q;

  // Jobs per ring and per flow of a ring
  logic            [   RINGS-1:0][  COUNT_W-1:0] window_used_q;
  logic            [   RINGS-1:0][  COUNT_W-1:0] pending_q;
  logic            [   RINGS-1:0]                pending_past_q;
  logic            [   RINGS-1:0][FLOWS-1:0][COUNT_W-1:0] flow_pending_q;
  logic            [   RINGS-1:0][FLOWS-1:0][ WAIT_W-1:0] wait_q;

  // Two watched jobs of one ring and flow, the first submitted ahead of the second
  logic                                          first_taken_q;
  logic                                          second_taken_q;
  logic            [  RING_W-1:0]                watch_ring_q;
  logic            [  FLOW_W-1:0]                watch_flow_q;
  logic                                          first_sent_q;
  logic                                          first_done_q;
  logic                                          second_sent_q;
  logic                                          desc_first;
  logic                                          desc_second;

  // Tags between dispatch and release
  logic            [JOB_TAGS-1:0]                live_q;
  logic            [JOB_TAGS-1:0][  RING_W-1:0]  live_ring_q;
  logic            [JOB_TAGS-1:0][  FLOW_W-1:0]  live_flow_q;
  logic            [JOB_TAGS-1:0]                live_first_q;
  logic            [JOB_TAGS-1:0]                live_second_q;
  logic            [JOB_TAGS-1:0][   AGE_W-1:0]  live_age_q;
  logic                                          job_flow_live;
  logic            [   FLOWS-1:0]                flow_live;

  // Fields of the dispatched and the released job
  logic            [  RING_W-1:0]                job_ring;
  logic            [  FLOW_W-1:0]                job_flow;
  logic                                          job_first;
  logic                                          job_second;
  logic            [  RING_W-1:0]                release_ring;

  // Mark the watched jobs in the cookie
  assign desc_first = mark_first && !first_taken_q;
  assign desc_second = mark_second && first_taken_q && !second_taken_q &&
      (desc_ring == watch_ring_q) && (FLOW_W'(desc_flow) == watch_flow_q);

  always_comb begin
    desc = '0;
    desc.ring = desc_ring;
    desc.flow_id = FLOW_W'(desc_flow);
    desc.malformed = desc_malformed;
    desc.cookie = {62'd0, desc_second, desc_first};
  end

  assign job_ring = job.ring;
  assign job_flow = job.flow_id;
  assign job_first = job.cookie[0];
  assign job_second = job.cookie[1];
  assign release_ring = live_ring_q[release_tag];

  // Completion ring configuration from the modelled heads
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_cring_cfg
    assign mask[ring] = 3'((4'(1) << size_q[ring]) - 4'(1));

    always_comb begin
      jring_cfg_used[ring] = '0;
      jring_cfg_used[ring].weight = weight[ring];
      cring_cfg[ring] = '0;
      cring_cfg[ring].size_log2 = 5'(size_q[ring]);
      cring_cfg[ring].head = CRING_INDEX_W'(head_q[ring]);
    end
  end

  assign lane_banks = '0;

  ppk_dispatch u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .csr_ring_jring_cfg           (jring_cfg_used),
      .csr_all_cring_cfg            (cring_cfg),
      .csr_all_cring_clear          ('0),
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

  always_comb begin
    flow_live = '0;
    job_flow_live = 1'b0;
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      for (int flow = 0; flow < FLOWS; flow++) begin
        if (live_q[tag] && (live_flow_q[tag] == FLOW_W'(flow))) begin
          flow_live[flow] = 1'b1;
        end
      end
      if (live_q[tag] && (live_flow_q[tag] == job_flow)) begin
        job_flow_live = 1'b1;
      end
    end
  end

  // Reset once at the start, then run
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    started_q <= !init_q;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Send descriptors in ring order within the window credits
  always_comb begin
    if (desc_valid) begin
      assume (desc_flow < FLOW_INDEX_W'(FLOWS));
      assume (window_used_q[desc_ring] < COUNT_W'(WINDOW));
    end
  end

  // Keep every completion ring size, two to eight entries
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      assume (cring_size_log2[ring] != 2'd0);
      if (started_q) begin
        assume (cring_size_log2[ring] == size_q[ring]);
      end
    end
  end

  // Release only dispatched tags
  always_comb begin
    if (release_valid) begin
      assume (live_q[release_tag]);
    end
  end

`ifdef PPK_PROGRESS
  // Open every port, release within PROMPT cycles, consume records at once
  always_comb begin
    assume (lane_ready == '1);
    assume (dma_ready && ctx_ready && result_ready);
    assume (consume == '1);
    for (int ring = 0; ring < RINGS; ring++) begin
      assume (weight[ring] <= 8'(WEIGHT_MAX));
      assume (cring_size_log2[ring] == 2'd3);
    end
    for (int tag = 0; tag < JOB_TAGS; tag++) begin
      if (live_q[tag] && (live_age_q[tag] == AGE_W'(PROMPT))) begin
        assume (release_valid && (release_tag == TAG_W'(tag)));
      end
    end
  end
`endif

  // Count jobs, completion entries and waits per ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q <= cring_size_log2;
      head_q <= '0;
      reserved_q <= '0;
      unread_q <= '0;
      window_used_q <= '0;
      pending_q <= '0;
      pending_past_q <= '0;
      flow_pending_q <= '0;
      wait_q <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        logic accepted;
        logic dispatched;
        logic released;
        logic consumed;
        accepted = desc_valid && desc_ready && (desc_ring == RING_W'(ring));
        dispatched = result_valid && (job_ring == RING_W'(ring));
        released = release_valid && (release_ring == RING_W'(ring));
        consumed = consume[ring] && (unread_q[ring] != '0);

        window_used_q[ring] <= window_used_q[ring] + COUNT_W'(accepted) -
            COUNT_W'(window_pop[ring]);
        pending_q[ring] <= pending_q[ring] + COUNT_W'(accepted) - COUNT_W'(dispatched);
        pending_past_q[ring] <= (pending_q[ring] != '0);
        reserved_q[ring] <= reserved_q[ring] + COUNT_W'(window_pop[ring]) -
            COUNT_W'(consumed);
        unread_q[ring] <= unread_q[ring] + COUNT_W'(released) - COUNT_W'(consumed);
        if (consumed) begin
          head_q[ring] <= (head_q[ring] + 1'b1) & mask[ring];
        end

        for (int flow = 0; flow < FLOWS; flow++) begin
          logic flow_accepted;
          logic flow_dispatched;
          flow_accepted = accepted && (desc_flow == FLOW_INDEX_W'(flow));
          flow_dispatched = dispatched && (job_flow == FLOW_W'(flow));
          flow_pending_q[ring][flow] <= flow_pending_q[ring][flow] + COUNT_W'(flow_accepted) -
              COUNT_W'(flow_dispatched);

          // A job waits while its flow has nothing in flight
          if ((flow_pending_q[ring][flow] != '0) && !flow_live[flow] && !flow_dispatched) begin
            if (wait_q[ring][flow] != WAIT_W'(PROGRESS_BOUND)) begin
              wait_q[ring][flow] <= wait_q[ring][flow] + 1'b1;
            end
          end else begin
            wait_q[ring][flow] <= '0;
          end
        end
      end
    end
  end

  // Follow the watched jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_taken_q <= 1'b0;
      second_taken_q <= 1'b0;
      watch_ring_q <= '0;
      watch_flow_q <= '0;
      first_sent_q <= 1'b0;
      first_done_q <= 1'b0;
      second_sent_q <= 1'b0;
    end else begin
      if (desc_valid && desc_ready && desc_first) begin
        first_taken_q <= 1'b1;
        watch_ring_q <= desc_ring;
        watch_flow_q <= FLOW_W'(desc_flow);
      end
      if (desc_valid && desc_ready && desc_second) begin
        second_taken_q <= 1'b1;
      end
      if (result_valid && job_first) begin
        first_sent_q <= 1'b1;
      end
      if (result_valid && job_second) begin
        second_sent_q <= 1'b1;
      end
      if (release_valid && live_first_q[release_tag]) begin
        first_done_q <= 1'b1;
      end
    end
  end

  // Follow the tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      live_ring_q <= '0;
      live_flow_q <= '0;
      live_first_q <= '0;
      live_second_q <= '0;
      live_age_q <= '0;
    end else begin
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (live_q[tag] && (live_age_q[tag] != AGE_W'(PROMPT))) begin
          live_age_q[tag] <= live_age_q[tag] + 1'b1;
        end
      end
      if (release_valid) begin
        live_q[release_tag] <= 1'b0;
      end
      if (result_valid) begin
        live_q[job.tag] <= 1'b1;
        live_ring_q[job.tag] <= job_ring;
        live_flow_q[job.tag] <= job_flow;
        live_first_q[job.tag] <= job_first;
        live_second_q[job.tag] <= job_second;
        live_age_q[job.tag] <= '0;
      end
    end
  end

  // Dispatcher state seen by the helper invariants
  localparam int unsigned JOB_W = $bits(ppk_job_t);
  localparam int unsigned INDEX_W = $clog2(WINDOW);

  logic     [   RINGS-1:0][  WINDOW-1:0]              entry_valid;
  logic     [   RINGS-1:0][  WINDOW-1:0][FLOW_W-1:0]  entry_flow;
  logic     [   RINGS-1:0][  WINDOW-1:0]              entry_malformed;
  logic     [   RINGS-1:0][  WINDOW-1:0]              entry_busy;
  logic     [   RINGS-1:0][  WINDOW-1:0][WINDOW-1:0]  entry_older;
  logic     [   RINGS-1:0][  WINDOW-1:0][WINDOW-1:0]  entry_same_flow;
  ppk_job_t [   RINGS-1:0][  WINDOW-1:0]              entry_body;
  logic     [   RINGS-1:0]                            candidate_valid;
  logic     [   RINGS-1:0][ INDEX_W-1:0]              candidate_index;
  logic     [   RINGS-1:0][  FLOW_W-1:0]              candidate_flow;
  logic     [   RINGS-1:0][CRING_INDEX_W-1:0]         reserve_tail;
  logic     [   RINGS-1:0][CRING_INDEX_W-1:0]         outstanding;
  ppk_job_t                                           read_job;
  ppk_job_t                                           held_job;
  ppk_job_t                                           spare_job;
  logic     [JOB_TAGS-1:0]                            tag_busy;
  logic     [JOB_TAGS-1:0][  FLOW_W-1:0]              tag_flow;
  logic                                               read_valid;
  logic     [   TAG_W-1:0]                            read_tag;
  logic                                               job_valid;
  logic     [   TAG_W-1:0]                            job_tag;
  logic                                               spare_valid;
  logic     [   TAG_W-1:0]                            spare_tag;
  logic                                               taken_valid;
  logic     [  FLOW_W-1:0]                            taken_flow;
  logic                                               freed_valid;
  logic     [  FLOW_W-1:0]                            freed_flow;

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_view
    assign entry_valid[ring] = u_dut.g_ring[ring].u_window.valid_q;
    assign entry_flow[ring] = u_dut.g_ring[ring].u_window.flow_q;
    assign entry_malformed[ring] = u_dut.g_ring[ring].u_window.malformed_q;
    assign entry_busy[ring] = u_dut.g_ring[ring].u_window.busy_q;
    assign entry_older[ring] = u_dut.g_ring[ring].u_window.older_q;
    assign entry_same_flow[ring] = u_dut.g_ring[ring].u_window.same_flow_q;
    assign candidate_valid[ring] = u_dut.g_ring[ring].u_window.candidate_valid_q;
    assign candidate_index[ring] = u_dut.g_ring[ring].u_window.candidate_index_q;
    assign candidate_flow[ring] = u_dut.g_ring[ring].u_window.candidate_flow_q;
    assign reserve_tail[ring] = u_dut.reserve_tail_q[ring];
    assign outstanding[ring] = u_dut.cring_outstanding[ring];

    for (genvar entry = 0; entry < WINDOW; entry++) begin : g_entry
      assign entry_body[ring][entry] =
          ppk_job_t'(u_dut.u_body.g_array.memory_q[ring * WINDOW + entry][JOB_W-1:0]);
    end
  end

  assign read_job = u_dut.read_job;
  assign held_job = u_dut.u_job.main_data_q;
  assign spare_job = u_dut.u_job.spare_data_q;
  assign tag_busy = u_dut.tag_busy_q;
  assign tag_flow = u_dut.tag_flow_q;
  assign read_valid = u_dut.read_valid_q;
  assign read_tag = u_dut.read_tag_q;
  assign job_valid = u_dut.u_job.main_valid_q;
  assign job_tag = held_job.tag;
  assign spare_valid = u_dut.u_job.spare_valid_q;
  assign spare_tag = spare_job.tag;
  assign taken_valid = u_dut.taken_valid_q;
  assign taken_flow = u_dut.taken_flow_q;
  assign freed_valid = u_dut.freed_valid_q;
  assign freed_flow = u_dut.freed_flow_q;

  // Helper invariants close the induction. The progress task assumes them because the prove
  // task proves them for every environment that the progress task allows.
`ifdef PPK_PROGRESS
`define PPK_LEMMA assume
`else
`define PPK_LEMMA assert
`endif

  always_comb begin
    if (rst_n && started_q) begin
      logic [COUNT_W-1:0] first_count;
      logic [COUNT_W-1:0] second_count;
      logic [COUNT_W-1:0] first_live_count;
      logic [COUNT_W-1:0] second_live_count;
      first_count = '0;
      second_count = '0;
      first_live_count = '0;
      second_live_count = '0;

      // Tags in the read stage, the job buffer or in flight
      `PPK_LEMMA (!spare_valid || job_valid);
      `PPK_LEMMA (!(read_valid && job_valid && (read_tag == job_tag)));
      `PPK_LEMMA (!(read_valid && spare_valid && (read_tag == spare_tag)));
      `PPK_LEMMA (!(spare_valid && (spare_tag == job_tag)));
      `PPK_LEMMA (!(read_valid && live_q[read_tag]));
      `PPK_LEMMA (!(job_valid && live_q[job_tag]));
      `PPK_LEMMA (!(spare_valid && live_q[spare_tag]));
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        `PPK_LEMMA (tag_busy[tag] == ((read_valid && (read_tag == TAG_W'(tag))) ||
                                      (job_valid && (job_tag == TAG_W'(tag))) ||
                                      (spare_valid && (spare_tag == TAG_W'(tag))) || live_q[tag]));
        if (live_q[tag]) begin
          `PPK_LEMMA (tag_flow[tag] == live_flow_q[tag]);
          first_live_count = first_live_count + COUNT_W'(live_first_q[tag]);
          second_live_count = second_live_count + COUNT_W'(live_second_q[tag]);
        end
        for (int other = tag + 1; other < JOB_TAGS; other++) begin
          `PPK_LEMMA (!(tag_busy[tag] && tag_busy[other] && (tag_flow[tag] == tag_flow[other])));
        end
        if (freed_valid && tag_busy[tag]) begin
          `PPK_LEMMA (tag_flow[tag] != freed_flow);
        end
      end
      if (read_valid) begin
        `PPK_LEMMA (tag_flow[read_tag] == read_job.flow_id);
      end
      if (job_valid) begin
        `PPK_LEMMA (tag_flow[job_tag] == held_job.flow_id);
      end
      if (spare_valid) begin
        `PPK_LEMMA (tag_flow[spare_tag] == spare_job.flow_id);
      end

      // Only the modelled flows are present
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (tag_busy[tag]) begin
          `PPK_LEMMA (tag_flow[tag] < FLOW_W'(FLOWS));
        end
      end
      if (read_valid) begin
        `PPK_LEMMA (read_job.flow_id < FLOW_W'(FLOWS));
      end
      if (job_valid) begin
        `PPK_LEMMA (held_job.flow_id < FLOW_W'(FLOWS));
      end
      if (spare_valid) begin
        `PPK_LEMMA (spare_job.flow_id < FLOW_W'(FLOWS));
      end

`ifdef PPK_PROGRESS
      // A run never counts up to the largest weight, so weights of one leave nothing to hold
      assert (u_dut.u_arb.used_q < 8'(WEIGHT_MAX));
`endif

      // The pick of the last cycle
      `PPK_LEMMA (taken_valid == (window_pop != '0));
      `PPK_LEMMA ((window_pop & (window_pop - 1'b1)) == '0);
      `PPK_LEMMA ((u_dut.u_arb.hold_q & (u_dut.u_arb.hold_q - 1'b1)) == '0);
      `PPK_LEMMA ((u_dut.u_arb.hold_q == '0) == (u_dut.u_arb.used_q == '0));
      if (taken_valid) begin
        `PPK_LEMMA (read_valid && (taken_flow == read_job.flow_id));
      end

      for (int ring = 0; ring < RINGS; ring++) begin
        logic [COUNT_W-1:0] used;
        logic [COUNT_W-1:0] in_flight;
        used = '0;
        in_flight = '0;

        // Window entries
        for (int entry = 0; entry < WINDOW; entry++) begin
          used = used + COUNT_W'(entry_valid[ring][entry]);
          if (entry_valid[ring][entry]) begin
            logic flow_busy;
            flow_busy = 1'b0;
            for (int tag = 0; tag < JOB_TAGS; tag++) begin
              if (tag_busy[tag] && (tag_flow[tag] == entry_flow[ring][entry])) begin
                flow_busy = 1'b1;
              end
            end
            `PPK_LEMMA (flow_busy ==
                        ((entry_busy[ring][entry] &&
                          !(freed_valid && (freed_flow == entry_flow[ring][entry]))) ||
                         (taken_valid && (taken_flow == entry_flow[ring][entry]))));
            `PPK_LEMMA (entry_flow[ring][entry] < FLOW_W'(FLOWS));
            `PPK_LEMMA (entry_body[ring][entry].ring == RING_W'(ring));
            `PPK_LEMMA (entry_body[ring][entry].flow_id == entry_flow[ring][entry]);
            `PPK_LEMMA (entry_body[ring][entry].malformed == entry_malformed[ring][entry]);
            `PPK_LEMMA (!entry_older[ring][entry][entry]);
            `PPK_LEMMA (!entry_same_flow[ring][entry][entry]);
            for (int other = 0; other < WINDOW; other++) begin
              if (entry_valid[ring][other] && (other != entry)) begin
                `PPK_LEMMA (entry_older[ring][entry][other] != entry_older[ring][other][entry]);
                `PPK_LEMMA (entry_same_flow[ring][entry][other] ==
                            (entry_older[ring][entry][other] &&
                             (entry_flow[ring][entry] == entry_flow[ring][other])));
                for (int third = 0; third < WINDOW; third++) begin
                  if (entry_valid[ring][third] && entry_older[ring][entry][other] &&
                      entry_older[ring][other][third]) begin
                    `PPK_LEMMA (entry_older[ring][entry][third]);
                  end
                end
              end
            end
          end
        end

        // Jobs of each flow waiting in the ring
        for (int flow = 0; flow < FLOWS; flow++) begin
          logic [COUNT_W-1:0] flow_used;
          flow_used = COUNT_W'(read_valid && (read_job.ring == RING_W'(ring)) &&
                               (read_job.flow_id == FLOW_W'(flow))) +
              COUNT_W'(job_valid && (held_job.ring == RING_W'(ring)) &&
                       (held_job.flow_id == FLOW_W'(flow))) +
              COUNT_W'(spare_valid && (spare_job.ring == RING_W'(ring)) &&
                       (spare_job.flow_id == FLOW_W'(flow)));
          for (int entry = 0; entry < WINDOW; entry++) begin
            flow_used = flow_used + COUNT_W'(entry_valid[ring][entry] &&
                                             (entry_flow[ring][entry] == FLOW_W'(flow)));
          end
          `PPK_LEMMA (flow_pending_q[ring][flow] == flow_used);
        end

        // Jobs picked and not released
        in_flight = COUNT_W'(read_valid && (read_job.ring == RING_W'(ring))) +
            COUNT_W'(job_valid && (held_job.ring == RING_W'(ring))) +
            COUNT_W'(spare_valid && (spare_job.ring == RING_W'(ring)));
        `PPK_LEMMA (window_used_q[ring] == used + COUNT_W'(window_pop[ring]));
        `PPK_LEMMA (pending_q[ring] == used + in_flight);
        for (int tag = 0; tag < JOB_TAGS; tag++) begin
          in_flight = in_flight + COUNT_W'(live_q[tag] && (live_ring_q[tag] == RING_W'(ring)));
        end
        if (window_pop[ring]) begin
          `PPK_LEMMA (read_job.ring == RING_W'(ring));
        end

        // Completion entry reservations
        `PPK_LEMMA ((reserve_tail[ring] & ~CRING_INDEX_W'(mask[ring])) == '0);
        `PPK_LEMMA ((head_q[ring] & ~mask[ring]) == '0);
        `PPK_LEMMA (outstanding[ring] ==
                    CRING_INDEX_W'((reserved_q[ring] + COUNT_W'(window_pop[ring])) &
                                   COUNT_W'(mask[ring])));
        `PPK_LEMMA (unread_q[ring] <= COUNT_W'(mask[ring]));
        `PPK_LEMMA ((reserved_q[ring] + COUNT_W'(window_pop[ring])) ==
                    (unread_q[ring] + in_flight));

        // A registered candidate not of the flow picked last is still eligible
        if (candidate_valid[ring] && !(taken_valid && (candidate_flow[ring] == taken_flow))) begin
          `PPK_LEMMA (entry_valid[ring][candidate_index[ring]]);
          `PPK_LEMMA (candidate_flow[ring] == entry_flow[ring][candidate_index[ring]]);
          `PPK_LEMMA ((entry_same_flow[ring][candidate_index[ring]] & entry_valid[ring]) == '0);
          `PPK_LEMMA (outstanding[ring] != CRING_INDEX_W'(mask[ring]));
          for (int tag = 0; tag < JOB_TAGS; tag++) begin
            `PPK_LEMMA (!(tag_busy[tag] && (tag_flow[tag] == candidate_flow[ring])));
          end
        end
      end

      // Where the watched jobs are
      for (int ring = 0; ring < RINGS; ring++) begin
        for (int entry = 0; entry < WINDOW; entry++) begin
          if (entry_valid[ring][entry]) begin
            first_count = first_count + COUNT_W'(entry_body[ring][entry].cookie[0]);
            second_count = second_count + COUNT_W'(entry_body[ring][entry].cookie[1]);
            if (entry_body[ring][entry].cookie[0]) begin
              `PPK_LEMMA ((RING_W'(ring) == watch_ring_q) &&
                          (entry_flow[ring][entry] == watch_flow_q));
            end
            if (entry_body[ring][entry].cookie[1]) begin
              `PPK_LEMMA ((RING_W'(ring) == watch_ring_q) &&
                          (entry_flow[ring][entry] == watch_flow_q));
              for (int other = 0; other < WINDOW; other++) begin
                if (entry_valid[ring][other] && entry_body[ring][other].cookie[0]) begin
                  `PPK_LEMMA (entry_older[ring][entry][other]);
                end
              end
            end
          end
        end
      end
      if (read_valid) begin
        first_count = first_count + COUNT_W'(read_job.cookie[0]);
        second_count = second_count + COUNT_W'(read_job.cookie[1]);
        if (read_job.cookie[0] || read_job.cookie[1]) begin
          `PPK_LEMMA ((read_job.ring == watch_ring_q) && (read_job.flow_id == watch_flow_q));
        end
        if (read_job.cookie[1]) begin
          `PPK_LEMMA (first_done_q);
        end
      end
      if (job_valid) begin
        first_count = first_count + COUNT_W'(held_job.cookie[0]);
        second_count = second_count + COUNT_W'(held_job.cookie[1]);
        if (held_job.cookie[0] || held_job.cookie[1]) begin
          `PPK_LEMMA ((held_job.ring == watch_ring_q) && (held_job.flow_id == watch_flow_q));
        end
        if (held_job.cookie[1]) begin
          `PPK_LEMMA (first_done_q);
        end
      end
      if (spare_valid) begin
        first_count = first_count + COUNT_W'(spare_job.cookie[0]);
        second_count = second_count + COUNT_W'(spare_job.cookie[1]);
        if (spare_job.cookie[0] || spare_job.cookie[1]) begin
          `PPK_LEMMA ((spare_job.ring == watch_ring_q) && (spare_job.flow_id == watch_flow_q));
        end
        if (spare_job.cookie[1]) begin
          `PPK_LEMMA (first_done_q);
        end
      end
      `PPK_LEMMA (first_count == COUNT_W'(first_taken_q && !first_sent_q));
      `PPK_LEMMA (second_count == COUNT_W'(second_taken_q && !second_sent_q));
      `PPK_LEMMA (first_live_count == COUNT_W'(first_sent_q && !first_done_q));
      `PPK_LEMMA (second_live_count <= COUNT_W'(second_sent_q));
      `PPK_LEMMA (!second_taken_q || first_taken_q);
      `PPK_LEMMA (!first_sent_q || first_taken_q);
      `PPK_LEMMA (!first_done_q || first_sent_q);
      `PPK_LEMMA (!second_sent_q || first_done_q);
      `PPK_LEMMA (!second_sent_q || second_taken_q);
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (live_q[tag] && (live_first_q[tag] || live_second_q[tag])) begin
          `PPK_LEMMA ((live_ring_q[tag] == watch_ring_q) && (live_flow_q[tag] == watch_flow_q));
        end
        if (live_q[tag] && live_second_q[tag]) begin
          `PPK_LEMMA (first_done_q);
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && started_q) begin
      // One job of a flow in flight, on a free tag
      if (result_valid) begin
        assert (!job_flow_live);
        assert (!live_q[job.tag]);
      end

      // The second watched job is dispatched after the first
      if (result_valid && job_second) begin
        assert (first_sent_q);
      end

      // The first watched job is released before the second is dispatched or released
      if ((result_valid && job_second) || (release_valid && live_second_q[release_tag])) begin
        assert (first_done_q);
      end

      // Each watched job is dispatched once
      if (result_valid) begin
        assert (!(job_first && first_sent_q));
        assert (!(job_second && second_sent_q));
      end

      // Dispatch only what was accepted, report idle only with nothing waiting
      for (int ring = 0; ring < RINGS; ring++) begin
        assert (!(result_valid && (job_ring == RING_W'(ring))) || (pending_q[ring] != '0));
        assert (!(idle && pending_past_q[ring]));
      end

      // Completion entries reserved and not consumed
      for (int ring = 0; ring < RINGS; ring++) begin
        assert ((reserved_q[ring] + COUNT_W'(window_pop[ring])) <= COUNT_W'(mask[ring]));
      end

`ifdef PPK_PROGRESS
      for (int ring = 0; ring < RINGS; ring++) begin
        for (int flow = 0; flow < FLOWS; flow++) begin
          assert (wait_q[ring][flow] < WAIT_W'(PROGRESS_BOUND));
        end
      end
`endif
    end
  end

endmodule

`undef PPK_LEMMA
