// Test plan cover points

module ppk_cover
  import ppk_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     m_axi_awvalid,
    input logic                                                     m_axi_awready,
    input logic              [AXI_ADDR_W-1:0]                       m_axi_awaddr,
    input logic                                                     m_axi_wvalid,
    input logic                                                     m_axi_wready,
    input logic              [AXI_DATA_W-1:0]                       m_axi_wdata,
    input logic              [AXI_STRB_W-1:0]                       m_axi_wstrb,
    input logic                                                     m_axi_wlast,
    input logic                                                     ring_dispatch_desc_valid,
    input logic                                                     dispatch_ring_desc_ready,
    input ppk_job_t                                                 ring_dispatch_desc,
    input logic              [     LANES-1:0][EVENTS_PER_CYCLE-1:0] verify_track_event_valid,
    input logic              [     LANES-1:0]                       track_verify_event_ready,
    input ppk_event_t        [     LANES-1:0][EVENTS_PER_CYCLE-1:0] verify_track_event,
    input ppk_jring_status_t [     RINGS-1:0]                       ring_csr_jring_status,
    input ppk_cring_status_t [     RINGS-1:0]                       result_csr_cring_status,
    input ppk_cring_cfg_t    [     RINGS-1:0]                       csr_all_cring_cfg,
    input logic                                                     ctx_csr_hit,
    input logic                                                     ctx_csr_miss,
    input logic              [WR_CLIENTS-1:0]                       client_axi_wr_req_valid,
    input logic              [WR_CLIENTS-1:0]                       axi_client_wr_req_ready,
    input ppk_slot_cmd_t                                            csr_rsm_slot_cmd,
    input logic              [     LANES-1:0]                       dma_lane_payload_valid
);

  localparam int unsigned CHECKED_FLAGS = ST_RESULT_ERROR + 1;
  localparam int unsigned AW_DEPTH = 64;
  localparam int unsigned W_DEPTH = 64;
  localparam int unsigned STATUS_LSB = 96;

  logic [CHECKED_FLAGS-1:0]       done_flags;
  logic [        RINGS-1:0]       jring_wrap;
  logic [        RINGS-1:0]       cring_fill;
  logic [              2:0]       link_form;
  logic                           malformed_accept;
  logic                           ctx_write_back;
  logic                           load_in_traffic;

  logic [        RINGS-1:0][15:0] jring_head_q;
  logic [        RINGS-1:0][15:0] cring_tail_q;
  logic [        RINGS-1:0][15:0] cring_mask;

  // Take status flags from the records written into a completion ring, which carry every
  // flag, rather than from the lanes' job reports, which lack those the result writer adds.
  // Write data may come before or after its address, so both are queued and paired in order.
  logic [AW_DEPTH-1:0]            aw_cpl_q;
  logic [$clog2(AW_DEPTH)-1:0]    aw_head_q;
  logic [$clog2(AW_DEPTH)-1:0]    aw_tail_q;
  logic [$clog2(AW_DEPTH):0]      aw_count_q;
  logic [W_DEPTH-1:0][STATUS_W-1:0] w_status_q;
  logic [W_DEPTH-1:0]             w_whole_q;
  logic [W_DEPTH-1:0]             w_last_q;
  logic [$clog2(W_DEPTH)-1:0]     w_head_q;
  logic [$clog2(W_DEPTH)-1:0]     w_tail_q;
  logic [$clog2(W_DEPTH):0]       w_count_q;
  logic                           aw_push;
  logic                           w_push;
  logic                           beat_pop;
  logic                           aw_in_cring;

  assign aw_push = m_axi_awvalid && m_axi_awready;
  assign w_push = m_axi_wvalid && m_axi_wready;
  assign beat_pop = (aw_count_q != '0) && (w_count_q != '0);

  // Find the completion ring an address falls in
  always_comb begin
    aw_in_cring = 1'b0;
    for (int ring = 0; ring < RINGS; ring++) begin
      if ((m_axi_awaddr >= csr_all_cring_cfg[ring].base) &&
          (m_axi_awaddr < csr_all_cring_cfg[ring].base +
                          (AXI_ADDR_W'(32) << csr_all_cring_cfg[ring].size_log2))) begin
        aw_in_cring = 1'b1;
      end
    end
  end

  // Queue addresses and beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q <= '0;
      aw_tail_q <= '0;
      aw_count_q <= '0;
      w_head_q <= '0;
      w_tail_q <= '0;
      w_count_q <= '0;
    end else begin
      if (aw_push) begin
        aw_cpl_q[aw_tail_q] <= aw_in_cring;
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_push) begin
        w_status_q[w_tail_q] <= m_axi_wdata[STATUS_LSB+:STATUS_W];
        w_whole_q[w_tail_q] <= &m_axi_wstrb[STATUS_LSB/8+:STATUS_W/8];
        w_last_q[w_tail_q] <= m_axi_wlast;
        w_tail_q <= w_tail_q + 1'b1;
      end
      if (beat_pop) begin
        w_head_q <= w_head_q + 1'b1;
        if (w_last_q[w_head_q]) aw_head_q <= aw_head_q + 1'b1;
      end
      aw_count_q <= aw_count_q + $bits(aw_count_q)'(aw_push) -
                    $bits(aw_count_q)'(beat_pop && w_last_q[w_head_q]);
      w_count_q <= w_count_q + $bits(w_count_q)'(w_push) - $bits(w_count_q)'(beat_pop);
    end
  end

  // Fail on a queue overflow, since every later pairing would be wrong
  assert property (@(posedge clk) disable iff (!rst_n)
      !((aw_count_q == $bits(aw_count_q)'(AW_DEPTH)) && aw_push) &&
      !((w_count_q == $bits(w_count_q)'(W_DEPTH)) && w_push))
  else $error("ppk_cover: write address or data queue overflow");

  // Flags of a record beat paired this cycle
  always_comb begin
    done_flags = '0;
    if (beat_pop && aw_cpl_q[aw_head_q] && w_whole_q[w_head_q]) begin
      done_flags = w_status_q[w_head_q][CHECKED_FLAGS-1:0];
    end
  end

  // Collect link forms of later components
  always_comb begin
    link_form = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
        if (verify_track_event_valid[lane][slot] && track_verify_event_ready[lane] &&
            (verify_track_event[lane][slot].rec.comp != '0)) begin
          link_form[verify_track_event[lane][slot].rec.form_in] = 1'b1;
        end
      end
    end
  end

  // Track ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jring_head_q <= '0;
      cring_tail_q <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        jring_head_q[ring] <= 16'(ring_csr_jring_status[ring].head);
        cring_tail_q[ring] <= result_csr_cring_status[ring].tail;
      end
    end
  end

  // A completion ring is full when a record leaves one entry free below the software head,
  // since the engine keeps at most 2^CR_SIZE - 1 records unconsumed
  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      cring_mask[ring] = 16'((32'd1 << csr_all_cring_cfg[ring].size_log2) - 32'd1);
      jring_wrap[ring] = 16'(ring_csr_jring_status[ring].head) < jring_head_q[ring];
      cring_fill[ring] = (result_csr_cring_status[ring].tail != cring_tail_q[ring]) &&
                         (((result_csr_cring_status[ring].tail + 16'd1) & cring_mask[ring]) ==
                          (csr_all_cring_cfg[ring].head & cring_mask[ring]));
    end
  end

  assign malformed_accept = ring_dispatch_desc_valid && dispatch_ring_desc_ready &&
                            ring_dispatch_desc.malformed;
  assign ctx_write_back = client_axi_wr_req_valid[WR_CTX] && axi_client_wr_req_ready[WR_CTX];
  assign load_in_traffic = (csr_rsm_slot_cmd.cmd == SLOT_CMD_LOAD) && (dma_lane_payload_valid != '0);

  // Completion status flags
  cover_status_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_MALFORMED]);
  cover_status_dma_error :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_DMA_ERROR]);
  cover_status_gap :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_GAP]);
  cover_status_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_OVERLAP]);
  cover_status_overlap_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_OVERLAP_MISMATCH]);
  cover_status_state_reset :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_STATE_RESET]);
  cover_status_retrigger :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_RETRIGGER]);
  cover_status_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_OVERFLOW]);
  cover_status_match_limit :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_MATCH_LIMIT]);
  cover_status_budget :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_BUDGET]);
  cover_status_ctx_error :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_CTX_ERROR]);
  cover_status_state_loss :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_STATE_LOSS]);
  cover_status_result_error :
  cover property (@(posedge clk) disable iff (!rst_n) done_flags[ST_RESULT_ERROR]);

  // Descriptor check reasons
  cover_reason_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      malformed_accept && ring_dispatch_desc.reason == REASON_LENGTH);
  cover_reason_segments :
  cover property (@(posedge clk) disable iff (!rst_n)
      malformed_accept && ring_dispatch_desc.reason == REASON_SEGMENTS);
  cover_reason_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      malformed_accept && ring_dispatch_desc.reason == REASON_SLOT);
  cover_reason_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
      malformed_accept && ring_dispatch_desc.reason == REASON_EPOCH);
  cover_reason_offset :
  cover property (@(posedge clk) disable iff (!rst_n)
      malformed_accept && ring_dispatch_desc.reason == REASON_OFFSET);
  cover_reason_flow :
  cover property (@(posedge clk) disable iff (!rst_n)
      malformed_accept && ring_dispatch_desc.reason == REASON_FLOW);

  // Link forms
  cover_link_counter :
  cover property (@(posedge clk) disable iff (!rst_n) link_form[FORM_COUNTER]);
  cover_link_bitmap :
  cover property (@(posedge clk) disable iff (!rst_n) link_form[FORM_BITMAP]);
  cover_link_interval :
  cover property (@(posedge clk) disable iff (!rst_n) link_form[FORM_INTERVAL]);

  // Rings
  cover_job_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) jring_wrap != '0);
  cover_cpl_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) cring_fill != '0);

  // Context cache
  cover_ctx_hit :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_csr_hit);
  cover_ctx_miss :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_csr_miss);
  cover_ctx_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_write_back);

  // Slot load while payload flows to a lane
  cover_load_in_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) load_in_traffic);

endmodule
