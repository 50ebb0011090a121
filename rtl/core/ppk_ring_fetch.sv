// Job ring fetch

module ppk_ring_fetch
  import ppk_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  ppk_cfg_t                           csr_all_cfg,
    input  ppk_jring_cfg_t    [     RINGS-1:0] csr_ring_jring_cfg,
    output ppk_jring_status_t [     RINGS-1:0] ring_csr_jring_status,
    output logic                               ring_csr_desc_error,
    output logic              [AXI_ADDR_W-1:0] ring_csr_error_addr,
    output logic                               ring_axi_rd_req_valid,
    input  logic                               axi_ring_rd_req_ready,
    output ppk_rd_req_t                        ring_axi_rd_req,
    input  logic                               axi_ring_rd_resp_valid,
    output logic                               ring_axi_rd_resp_ready,
    input  ppk_rd_resp_t                       axi_ring_rd_resp,
    input  ppk_slot_status_t  [     SLOTS-1:0] rsm_all_slot_status,
    output ppk_slot_ref_t                      ring_rsm_ref_inc,
    output logic                               ring_dispatch_desc_valid,
    input  logic                               dispatch_ring_desc_ready,
    output ppk_job_t                           ring_dispatch_desc,
    input  logic              [     RINGS-1:0] dispatch_ring_window_pop,
    output logic                               ring_csr_idle
);

  localparam int unsigned BURST_DESCS = 4;
  localparam int unsigned DESC_BEATS = 2;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned CREDIT_W = $clog2(WINDOW + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(WINDOW);
  localparam int unsigned COUNT_W = $clog2(BURST_DESCS + 1);
  localparam int unsigned BEAT_W = $clog2(BURST_DESCS * DESC_BEATS);
  localparam int unsigned OFFSET_W = $clog2(BURST_DESCS);
  localparam int unsigned OPEN_BURSTS = 16;
  localparam int unsigned OPEN_W = $clog2(OPEN_BURSTS + 1);
  localparam int unsigned BUFFER_DEPTH = RINGS * WINDOW;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned DESC_SHIFT = 6;

  typedef struct packed {
    logic [RING_W-1:0]       ring;
    logic [SLOT_INDEX_W-1:0] first;
    logic [COUNT_W-1:0]      count;
  } burst_t;

  // Per-ring state
  logic        [        RINGS-1:0][     INDEX_W-1:0] head_q;
  logic        [        RINGS-1:0][     INDEX_W-1:0] fetch_q;
  logic        [        RINGS-1:0][    CREDIT_W-1:0] credit_q;
  logic        [        RINGS-1:0]                   stopped_q;
  logic        [        RINGS-1:0]                   drain_q;
  logic        [        RINGS-1:0][    CREDIT_W-1:0] inflight_q;
  logic        [        RINGS-1:0][      BEAT_W-1:0] beat_q;
  logic        [        RINGS-1:0]                   burst_error_q;
  logic        [        RINGS-1:0][SLOT_INDEX_W-1:0] buffer_slot_q;
  logic        [        RINGS-1:0]                   eligible_q;
  logic        [        RINGS-1:0][     COUNT_W-1:0] length_q;
  logic        [        RINGS-1:0][     INDEX_W-1:0] size_mask;

  // Selection
  logic                                              fetch_on;
  logic        [        RINGS-1:0]                   request;
  logic        [        RINGS-1:0][             7:0] weight;
  logic        [        RINGS-1:0]                   grant;
  logic                                              select_allowed;
  logic                                              select;
  logic        [       RING_W-1:0]                   select_ring;
  logic                                              select_gap_q;
  logic        [       OPEN_W-1:0]                   open_q;

  // Request stages
  logic                                              sel_valid_q;
  logic        [       RING_W-1:0]                   sel_ring_q;
  logic        [      INDEX_W-1:0]                   sel_index_q;
  logic        [      COUNT_W-1:0]                   sel_count_q;
  logic        [   AXI_ADDR_W-1:0]                   sel_base_q;
  logic        [   AXI_ADDR_W-1:0]                   select_base;
  logic                                              sel_move;
  logic                                              sel_free;
  logic                                              req_valid_q;
  ppk_rd_req_t                                       req_q;

  // Responses
  logic        [       RING_W-1:0]                   resp_ring;
  logic                                              resp_error;
  logic        [        RINGS-1:0]                   beat_hit;
  logic        [        RINGS-1:0]                   ok_done;
  logic        [        RINGS-1:0]                   drop_done;
  logic        [        RINGS-1:0]                   error_new;
  logic        [       BEAT_W-1:0]                   resp_beat;
  logic        [BUFFER_ADDR_W-1:0]                   write_addr;

  // Buffer write stage
  logic                                              write_even_q;
  logic                                              write_odd_q;
  logic        [BUFFER_ADDR_W-1:0]                   write_addr_q;
  logic        [   AXI_DATA_W-1:0]                   write_data_q;

  // Error report
  logic                                              error_valid_q;
  logic        [   AXI_ADDR_W-1:0]                   error_base_q;
  logic        [      INDEX_W-1:0]                   error_index_q;
  logic                                              desc_error_q;
  logic        [   AXI_ADDR_W-1:0]                   error_addr_q;

  // Completed bursts and readout
  logic                                              burst_push;
  burst_t                                            burst_in;
  logic                                              burst_push_q;
  burst_t                                            burst_in_q;
  logic                                              burst_valid;
  logic                                              burst_pop;
  burst_t                                            burst_out;
  logic        [     OFFSET_W-1:0]                   burst_offset_q;
  logic                                              read_issue;
  logic        [BUFFER_ADDR_W-1:0]                   read_addr;
  logic                                              read_valid_q;
  logic        [       RING_W-1:0]                   read_ring_q;
  logic        [   AXI_DATA_W-1:0]                   even_data;
  logic        [   AXI_DATA_W-1:0]                   odd_data;
  logic                                              check_advance;

  // The open burst count bounds the queue, so its count and ready are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       OPEN_W-1:0]                   burst_count;
  logic                                              burst_room;
  logic                                              unused_inputs;
  assign unused_inputs = ^{csr_all_cfg.generation, csr_all_cfg.ctx_base,
                           csr_all_cfg.match_limit, csr_all_cfg.cycle_budget,
                           csr_all_cfg.run_ahead, burst_count, burst_room};
  /* verilator lint_on UNUSEDSIGNAL */

  assign fetch_on = csr_all_cfg.enabled && !csr_all_cfg.stop;

  // Work out each ring's next burst one cycle ahead
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_plan
    logic [ INDEX_W-1:0] available;
    logic [   INDEX_W:0] to_wrap;
    logic [OFFSET_W-1:0] block_offset;
    logic [ COUNT_W-1:0] to_boundary;
    logic [ COUNT_W-1:0] length;

    assign size_mask[ring] = INDEX_W'((17'(1) << csr_ring_jring_cfg[ring].size_log2) - 17'(1));
    assign available = (csr_ring_jring_cfg[ring].tail - fetch_q[ring]) & size_mask[ring];
    assign to_wrap = {1'b0, size_mask[ring]} - {1'b0, fetch_q[ring]} + 1'b1;

    // Stop a burst at a 256-byte boundary, which the ring base need not be aligned to
    assign block_offset = csr_ring_jring_cfg[ring].base[DESC_SHIFT+:OFFSET_W] +
        fetch_q[ring][OFFSET_W-1:0];
    assign to_boundary = COUNT_W'(BURST_DESCS) - COUNT_W'(block_offset);

    always_comb begin
      length = to_boundary;
      if (available < INDEX_W'(length)) begin
        length = COUNT_W'(available);
      end
      if (to_wrap < (INDEX_W + 1)'(length)) begin
        length = COUNT_W'(to_wrap);
      end
      if (credit_q[ring] < CREDIT_W'(length)) begin
        length = COUNT_W'(credit_q[ring]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eligible_q[ring] <= 1'b0;
        length_q[ring]   <= '0;
      end else begin
        eligible_q[ring] <= (available != '0) && (credit_q[ring] != '0);
        length_q[ring]   <= length;
      end
    end

    assign request[ring] = eligible_q[ring] && csr_ring_jring_cfg[ring].enable &&
        !csr_ring_jring_cfg[ring].clear && !stopped_q[ring] && !drain_q[ring];
    assign weight[ring] = csr_ring_jring_cfg[ring].weight;
  end

  // Pick a ring; a burst is selected at most every other cycle so that the plan above has seen
  // the previous selection
  assign sel_move = sel_valid_q && (!req_valid_q || axi_ring_rd_req_ready);
  assign sel_free = !sel_valid_q || sel_move;
  assign select_allowed = fetch_on && !select_gap_q && sel_free && (open_q < OPEN_W'(OPEN_BURSTS));

  ppk_wrr_arb #(
      .N       (RINGS),
      .WEIGHT_W(8)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .weight (weight),
      .advance(select_allowed),
      .grant  (grant)
  );

  assign select = select_allowed && (grant != '0);

  always_comb begin
    select_ring = '0;
    select_base = '0;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (grant[ring]) begin
        select_ring = RING_W'(ring);
      end
      select_base = select_base | (csr_ring_jring_cfg[ring].base & {AXI_ADDR_W{grant[ring]}});
    end
  end

  // Hold the selection with its ring base, then form the request. The base is taken at the
  // selection to keep the ring multiplexer off the address adder; it cannot change before the
  // request, because a ring's base is written only while the ring is disabled and empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_gap_q <= 1'b0;
      sel_valid_q <= 1'b0;
      sel_ring_q <= '0;
      sel_index_q <= '0;
      sel_count_q <= '0;
      sel_base_q <= '0;
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      select_gap_q <= select;
      if (select) begin
        sel_valid_q <= 1'b1;
        sel_ring_q  <= select_ring;
        sel_index_q <= fetch_q[select_ring];
        sel_count_q <= length_q[select_ring];
        sel_base_q  <= select_base;
      end else if (sel_move) begin
        sel_valid_q <= 1'b0;
      end
      if (sel_move) begin
        req_valid_q <= 1'b1;
        req_q.addr  <= sel_base_q + (AXI_ADDR_W'(sel_index_q) << DESC_SHIFT);
        req_q.len   <= 8'((sel_count_q * DESC_BEATS) - 1);
        req_q.tag   <= CLIENT_TAG_W'(sel_ring_q);
      end else if (axi_ring_rd_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign ring_axi_rd_req_valid = req_valid_q;
  assign ring_axi_rd_req = req_q;

  // Take every beat; the buffer has room for every selected descriptor
  assign ring_axi_rd_resp_ready = 1'b1;
  assign resp_ring = RING_W'(axi_ring_rd_resp.tag);
  assign resp_error = (axi_ring_rd_resp.resp != AXI_RESP_OKAY);
  assign resp_beat = beat_q[resp_ring];
  assign write_addr = {resp_ring, buffer_slot_q[resp_ring] + SLOT_INDEX_W'(resp_beat[BEAT_W-1:1])};

  // Track each ring's bursts
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    logic                last_hit;
    logic                burst_bad;
    logic [ COUNT_W-1:0] count;
    logic                select_hit;
    logic                drain_end;
    logic [CREDIT_W-1:0] credit_back;
    logic [CREDIT_W-1:0] credit_used;

    assign beat_hit[ring] = axi_ring_rd_resp_valid && (resp_ring == RING_W'(ring));
    assign last_hit = beat_hit[ring] && axi_ring_rd_resp.last;
    assign burst_bad = burst_error_q[ring] || resp_error;
    assign count = COUNT_W'(beat_q[ring][BEAT_W-1:1]) + 1'b1;
    assign ok_done[ring] = last_hit && !drain_q[ring] && !burst_bad;
    assign drop_done[ring] = last_hit && (drain_q[ring] || burst_bad);
    assign error_new[ring] = last_hit && !drain_q[ring] && burst_bad;
    assign select_hit = select && grant[ring];
    assign drain_end = drain_q[ring] && (inflight_q[ring] == '0);
    assign credit_back = CREDIT_W'(dispatch_ring_window_pop[ring]) +
        (drop_done[ring] ? CREDIT_W'(count) : '0);
    assign credit_used = select_hit ? CREDIT_W'(length_q[ring]) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[ring] <= '0;
        fetch_q[ring] <= '0;
        credit_q[ring] <= CREDIT_W'(WINDOW);
        stopped_q[ring] <= 1'b0;
        drain_q[ring] <= 1'b0;
        inflight_q[ring] <= '0;
        beat_q[ring] <= '0;
        burst_error_q[ring] <= 1'b0;
        buffer_slot_q[ring] <= '0;
      end else begin
        credit_q[ring]   <= credit_q[ring] + credit_back - credit_used;
        inflight_q[ring] <= inflight_q[ring] + CREDIT_W'(select_hit) - CREDIT_W'(last_hit);

        if (beat_hit[ring]) begin
          beat_q[ring] <= axi_ring_rd_resp.last ? '0 : beat_q[ring] + 1'b1;
          burst_error_q[ring] <= !axi_ring_rd_resp.last && burst_bad;
        end

        if (ok_done[ring]) begin
          buffer_slot_q[ring] <= buffer_slot_q[ring] + SLOT_INDEX_W'(count);
        end

        // Head and fetch index
        if (csr_ring_jring_cfg[ring].clear) begin
          head_q[ring]  <= '0;
          fetch_q[ring] <= '0;
        end else begin
          if (ok_done[ring]) begin
            head_q[ring] <= (head_q[ring] + INDEX_W'(count)) & size_mask[ring];
          end
          if (select_hit) begin
            fetch_q[ring] <= (fetch_q[ring] + INDEX_W'(length_q[ring])) & size_mask[ring];
          end else if (drain_end) begin
            fetch_q[ring] <= head_q[ring];
          end
        end

        // Stop on a read error and drop the ring's later bursts
        if (error_new[ring]) begin
          stopped_q[ring] <= 1'b1;
          drain_q[ring]   <= 1'b1;
        end else begin
          if (csr_ring_jring_cfg[ring].clear || csr_ring_jring_cfg[ring].resume) begin
            stopped_q[ring] <= 1'b0;
          end
          if (drain_end) begin
            drain_q[ring] <= 1'b0;
          end
        end
      end
    end

    assign ring_csr_jring_status[ring].head = head_q[ring];
    assign ring_csr_jring_status[ring].stopped = stopped_q[ring];
  end

  // Count bursts selected but not yet read out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(select) - OPEN_W'(drop_done != '0) - OPEN_W'(burst_pop);
    end
  end

  // Report the address of a failed burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      error_base_q  <= '0;
      error_index_q <= '0;
      desc_error_q  <= 1'b0;
      error_addr_q  <= '0;
    end else begin
      error_valid_q <= (error_new != '0);
      if (error_new != '0) begin
        error_base_q  <= csr_ring_jring_cfg[resp_ring].base;
        error_index_q <= head_q[resp_ring];
      end
      desc_error_q <= error_valid_q;
      if (error_valid_q) begin
        error_addr_q <= error_base_q + (AXI_ADDR_W'(error_index_q) << DESC_SHIFT);
      end
    end
  end

  assign ring_csr_desc_error = desc_error_q;
  assign ring_csr_error_addr = error_addr_q;

  // Register each beat's write ahead of the buffer macros
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_even_q <= 1'b0;
      write_odd_q  <= 1'b0;
      write_addr_q <= '0;
    end else begin
      write_even_q <= axi_ring_rd_resp_valid && !resp_beat[0];
      write_odd_q  <= axi_ring_rd_resp_valid && resp_beat[0];
      if (axi_ring_rd_resp_valid) begin
        write_addr_q <= write_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_ring_rd_resp_valid) begin
      write_data_q <= axi_ring_rd_resp.data;
    end
  end

  // Burst buffer, even and odd beats of each descriptor side by side
  ppk_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer_even (
      .clk       (clk),
      .read      (read_issue),
      .read_addr (read_addr),
      .read_data (even_data),
      .write     (write_even_q),
      .write_addr(write_addr_q),
      .write_data(write_data_q)
  );

  ppk_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer_odd (
      .clk       (clk),
      .read      (read_issue),
      .read_addr (read_addr),
      .read_data (odd_data),
      .write     (write_odd_q),
      .write_addr(write_addr_q),
      .write_data(write_data_q)
  );

  // Queue completed bursts in arrival order
  assign burst_push = (ok_done != '0);
  assign burst_in.ring = resp_ring;
  assign burst_in.first = buffer_slot_q[resp_ring];
  assign burst_in.count = COUNT_W'(resp_beat[BEAT_W-1:1]) + 1'b1;

  // Queue a burst in the cycle its last beat is written, so that its first read comes a cycle
  // later. A read of the entry being written would return the old data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_push_q <= 1'b0;
      burst_in_q   <= '0;
    end else begin
      burst_push_q <= burst_push;
      if (burst_push) begin
        burst_in_q <= burst_in;
      end
    end
  end

  ppk_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(OPEN_BURSTS)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_push_q),
      .in_ready (burst_room),
      .in_data  (burst_in_q),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_out),
      .count    (burst_count)
  );

  // Read one descriptor a cycle into the checks
  assign check_advance = !ring_dispatch_desc_valid || dispatch_ring_desc_ready;
  assign read_issue = burst_valid && check_advance;
  assign burst_pop = read_issue && (COUNT_W'(burst_offset_q) + 1'b1 == burst_out.count);
  assign read_addr = {burst_out.ring, burst_out.first + SLOT_INDEX_W'(burst_offset_q)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_offset_q <= '0;
      read_valid_q <= 1'b0;
      read_ring_q <= '0;
    end else begin
      if (burst_pop) begin
        burst_offset_q <= '0;
      end else if (read_issue) begin
        burst_offset_q <= burst_offset_q + 1'b1;
      end
      if (check_advance) begin
        read_valid_q <= read_issue;
        read_ring_q  <= burst_out.ring;
      end
    end
  end

  ppk_desc_check u_desc_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .check_advance      (check_advance),
      .desc_valid         (read_valid_q),
      .desc_ring          (read_ring_q),
      .desc               ({odd_data, even_data}),
      .rsm_all_slot_status(rsm_all_slot_status),
      .ring_rsm_ref_inc   (ring_rsm_ref_inc),
      .job_valid          (ring_dispatch_desc_valid),
      .job                (ring_dispatch_desc)
  );

  // Report idle once every window credit is back
  always_comb begin
    ring_csr_idle = 1'b1;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (credit_q[ring] != CREDIT_W'(WINDOW)) begin
        ring_csr_idle = 1'b0;
      end
    end
  end

endmodule
