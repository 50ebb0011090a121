// Pupuke-DPI scan engine top level

module ppk_top
  import ppk_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  // Register port
  input  logic                     s_axil_awvalid,
  output logic                     s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr,
  input  logic [2:0]               s_axil_awprot,
  input  logic                     s_axil_wvalid,
  output logic                     s_axil_wready,
  input  logic [AXIL_DATA_W-1:0]   s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  output logic                     s_axil_bvalid,
  input  logic                     s_axil_bready,
  output logic [1:0]               s_axil_bresp,
  input  logic                     s_axil_arvalid,
  output logic                     s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr,
  input  logic [2:0]               s_axil_arprot,
  output logic                     s_axil_rvalid,
  input  logic                     s_axil_rready,
  output logic [AXIL_DATA_W-1:0]   s_axil_rdata,
  output logic [1:0]               s_axil_rresp,

  // Memory port
  output logic                     m_axi_awvalid,
  input  logic                     m_axi_awready,
  output logic [AXI_ID_W-1:0]      m_axi_awid,
  output logic [AXI_ADDR_W-1:0]    m_axi_awaddr,
  output logic [7:0]               m_axi_awlen,
  output logic [2:0]               m_axi_awsize,
  output logic [1:0]               m_axi_awburst,
  output logic [3:0]               m_axi_awcache,
  output logic [2:0]               m_axi_awprot,
  output logic                     m_axi_wvalid,
  input  logic                     m_axi_wready,
  output logic [AXI_DATA_W-1:0]    m_axi_wdata,
  output logic [AXI_STRB_W-1:0]    m_axi_wstrb,
  output logic                     m_axi_wlast,
  input  logic                     m_axi_bvalid,
  output logic                     m_axi_bready,
  input  logic [AXI_ID_W-1:0]      m_axi_bid,
  input  logic [1:0]               m_axi_bresp,
  output logic                     m_axi_arvalid,
  input  logic                     m_axi_arready,
  output logic [AXI_ID_W-1:0]      m_axi_arid,
  output logic [AXI_ADDR_W-1:0]    m_axi_araddr,
  output logic [7:0]               m_axi_arlen,
  output logic [2:0]               m_axi_arsize,
  output logic [1:0]               m_axi_arburst,
  output logic [3:0]               m_axi_arcache,
  output logic [2:0]               m_axi_arprot,
  input  logic                     m_axi_rvalid,
  output logic                     m_axi_rready,
  input  logic [AXI_ID_W-1:0]      m_axi_rid,
  input  logic [AXI_DATA_W-1:0]    m_axi_rdata,
  input  logic [1:0]               m_axi_rresp,
  input  logic                     m_axi_rlast,

  output logic [IRQ_LINES-1:0]     irq
);

  logic rst_sync_n;

  // Register block
  ppk_cfg_t                          csr_all_cfg;
  ppk_jring_cfg_t    [RINGS-1:0]     csr_ring_jring_cfg;
  ppk_jring_status_t [RINGS-1:0]     ring_csr_jring_status;
  ppk_cring_cfg_t    [RINGS-1:0]     csr_all_cring_cfg;
  logic              [RINGS-1:0]     csr_all_cring_clear;
  ppk_cring_status_t [RINGS-1:0]     result_csr_cring_status;
  ppk_slot_cmd_t                     csr_rsm_slot_cmd;
  ppk_slot_status_t  [SLOTS-1:0]     rsm_all_slot_status;
  ppk_ctx_cmd_t                      csr_ctx_cmd;
  logic                              ctx_csr_cmd_busy;
  logic              [RINGS-1:0]     csr_irq_cring_clear;
  logic              [RINGS-1:0]     csr_irq_cring_mask;
  logic              [RINGS-1:0]     irq_csr_cring_pending;
  logic                              csr_irq_err_active;
  logic              [2:0]           csr_irq_err_line;
  logic              [ERR_BITS-1:0]  all_csr_err_set;
  logic              [AXI_ADDR_W-1:0] all_csr_err_addr;
  logic              [PERF_COUNTERS-1:0][7:0] all_csr_perf_add;
  logic                              lane_csr_switch_valid;
  logic              [15:0]          lane_csr_switch_cycles;
  ppk_lane_state_e   [LANES-1:0]     lane_csr_state;
  ppk_chan_beat_t                    axi_csr_chan_beat;
  logic                              all_csr_idle;

  // Descriptor fetch and dispatch
  logic                              ring_dispatch_desc_valid;
  logic                              dispatch_ring_desc_ready;
  ppk_job_t                          ring_dispatch_desc;
  logic              [RINGS-1:0]     dispatch_ring_window_pop;
  ppk_slot_ref_t                     ring_rsm_ref_inc;
  logic                              ring_csr_desc_error;
  logic                              ring_csr_idle;
  logic              [AXI_ADDR_W-1:0] ring_csr_error_addr;

  logic              [LANES-1:0]     dispatch_lane_job_valid;
  logic              [LANES-1:0]     lane_dispatch_job_ready;
  ppk_job_t                          dispatch_all_job;
  logic                              dispatch_dma_job_valid;
  logic                              dma_dispatch_job_ready;
  logic                              dispatch_ctx_load_valid;
  logic                              ctx_dispatch_load_ready;
  logic                              dispatch_result_job_valid;
  logic                              result_dispatch_job_ready;
  logic                              result_dispatch_release_valid;
  logic              [TAG_W-1:0]     result_dispatch_release_tag;
  ppk_lane_banks_t   [LANES-1:0]     lane_dispatch_banks;
  logic                              dispatch_csr_idle;

  // Manager port clients
  logic              [RD_CLIENTS-1:0] client_axi_rd_req_valid;
  logic              [RD_CLIENTS-1:0] axi_client_rd_req_ready;
  ppk_rd_req_t       [RD_CLIENTS-1:0] client_axi_rd_req;
  logic              [RD_CLIENTS-1:0] axi_client_rd_resp_valid;
  logic              [RD_CLIENTS-1:0] client_axi_rd_resp_ready;
  ppk_rd_resp_t                       axi_client_rd_resp;
  logic              [WR_CLIENTS-1:0] client_axi_wr_req_valid;
  logic              [WR_CLIENTS-1:0] axi_client_wr_req_ready;
  ppk_wr_req_t       [WR_CLIENTS-1:0] client_axi_wr_req;
  logic              [WR_CLIENTS-1:0] client_axi_wr_data_valid;
  logic              [WR_CLIENTS-1:0] axi_client_wr_data_ready;
  ppk_wr_data_t      [WR_CLIENTS-1:0] client_axi_wr_data;
  logic              [WR_CLIENTS-1:0] axi_client_wr_resp_valid;
  logic              [WR_CLIENTS-1:0] client_axi_wr_resp_ready;
  ppk_wr_resp_t                       axi_client_wr_resp;
  logic                               axi_csr_idle;

  // Payload
  logic              [LANES-1:0]     dma_lane_payload_valid;
  logic              [LANES-1:0]     lane_dma_payload_ready;
  ppk_payload_t      [LANES-1:0]     dma_lane_payload;
  logic              [LANES-1:0]     lane_dma_beat_consumed;
  logic              [LANES-1:0]     lane_dma_abort;
  logic              [LANES-1:0]     lane_dma_pace_hold;
  logic              [LANES-1:0]     ctx_lane_known_valid;
  logic              [TAG_W-1:0]     ctx_lane_known_tag;
  logic              [RD_CLIENTS-1:0] client_rd_req_fire;
  logic              [RD_CLIENTS-1:0][7:0] client_rd_req_len;
  logic                              dma_csr_idle;

  // Contexts
  logic              [LANES-1:0]     ctx_lane_load_valid;
  logic              [LANES-1:0]     lane_ctx_load_ready;
  ppk_ctx_beat_t     [LANES-1:0]     ctx_lane_load;
  logic              [LANES-1:0]     lane_ctx_save_req_valid;
  logic              [LANES-1:0]     ctx_lane_save_req_ready;
  ppk_save_req_t     [LANES-1:0]     lane_ctx_save_req;
  logic              [LANES-1:0]     lane_ctx_save_valid;
  logic              [LANES-1:0]     ctx_lane_save_ready;
  ppk_ctx_beat_t     [LANES-1:0]     lane_ctx_save;
  logic              [LANES-1:0]     ctx_lane_save_done;
  ppk_slot_ref_t                     ctx_rsm_ref_inc;
  ppk_slot_ref_t                     ctx_rsm_ref_dec;
  logic                              ctx_csr_read_error;
  logic                              ctx_csr_write_error;
  logic              [AXI_ADDR_W-1:0] ctx_csr_error_addr;
  logic                              ctx_csr_hit;
  logic                              ctx_csr_miss;
  logic                              ctx_csr_idle;

  // Ruleset manager
  logic                              rsm_verify_store_wr_valid;
  logic                              verify_rsm_store_wr_ready;
  ppk_store_wr_t                     rsm_verify_store_wr;
  ppk_slot_layout_t  [SLOTS-1:0]     rsm_verify_layout;
  logic              [LANES-1:0]     lane_rsm_fill_req_valid;
  logic              [LANES-1:0]     rsm_lane_fill_req_ready;
  ppk_fill_req_t     [LANES-1:0]     lane_rsm_fill_req;
  logic              [LANES-1:0]     rsm_lane_table_wr_valid;
  ppk_table_wr_t                     rsm_lane_table_wr;
  ppk_slot_ref_t                     result_rsm_ref_dec;
  logic                              rsm_csr_load_error;
  logic              [AXI_ADDR_W-1:0] rsm_csr_error_addr;
  logic                              rsm_csr_idle;

  // Lane, verifier and tracker
  logic              [LANES-1:0]     lane_verify_cand_valid;
  logic              [LANES-1:0]     verify_lane_cand_ready;
  ppk_cand_t         [LANES-1:0]     lane_verify_cand;
  ppk_watermark_t    [LANES-1:0]     lane_verify_watermark;
  logic              [LANES-1:0]     verify_lane_hist_valid;
  logic              [LANES-1:0][POS_W-1:0] verify_lane_hist_pos;
  logic              [LANES-1:0][TAIL_BYTES*8-1:0] lane_verify_hist_data;
  logic              [LANES-1:0][TAIL_BYTES*8-1:0] lane_verify_hist_folded;
  logic              [LANES-1:0][LIT_LEN_W-1:0] lane_verify_hist_len;
  logic              [LANES-1:0]     verify_lane_hold_valid;
  logic              [LANES-1:0][POS_W-1:0] verify_lane_hold_pos;
  logic              [LANES-1:0][EVENTS_PER_CYCLE-1:0] verify_track_event_valid;
  logic              [LANES-1:0]     track_verify_event_ready;
  ppk_event_t        [LANES-1:0][EVENTS_PER_CYCLE-1:0] verify_track_event;
  ppk_watermark_t    [LANES-1:0]     verify_track_watermark;
  logic              [LANES-1:0]     verify_lane_event_wait;
  logic              [LANES-1:0]     verify_csr_candidate;
  logic              [LANES-1:0]     verify_csr_confirm;
  logic              [LANES-1:0][2:0] verify_csr_events;
  logic                              verify_csr_idle;

  logic              [LANES-1:0]     lane_track_job_valid;
  logic              [LANES-1:0]     track_lane_job_ready;
  ppk_track_job_t    [LANES-1:0]     lane_track_job;
  logic              [LANES-1:0]     lane_track_class_valid;
  logic              [LANES-1:0]     track_lane_class_ready;
  ppk_class_beat_t   [LANES-1:0]     lane_track_class;
  logic              [LANES-1:0]     lane_track_ctx_valid;
  logic              [LANES-1:0]     track_lane_ctx_ready;
  ppk_ctx_beat_t     [LANES-1:0]     lane_track_ctx;
  logic              [LANES-1:0]     lane_track_save_req_valid;
  logic              [LANES-1:0]     track_lane_save_req_ready;
  logic              [LANES-1:0][TAG_W-1:0] lane_track_save_tag;
  logic              [LANES-1:0]     track_lane_save_valid;
  logic              [LANES-1:0]     lane_track_save_ready;
  ppk_ctx_beat_t     [LANES-1:0]     track_lane_save;
  logic              [LANES-1:0][7:0] track_lane_save_count;
  logic              [LANES-1:0]     track_lane_save_decided;
  logic              [LANES-1:0]     track_lane_save_dropped;
  logic              [LANES-1:0]     track_lane_done_valid;
  logic              [LANES-1:0]     lane_track_done_ready;
  ppk_track_done_t   [LANES-1:0]     track_lane_done;
  logic              [LANES-1:0]     track_lane_mark_wait;
  logic              [LANES-1:0]     track_csr_idle;

  // Results
  logic              [LANES-1:0]     track_result_match_valid;
  logic              [LANES-1:0]     result_track_match_ready;
  ppk_match_group_t  [LANES-1:0]     track_result_match;
  logic              [LANES-1:0]     lane_result_done_valid;
  logic              [LANES-1:0]     result_lane_done_ready;
  ppk_lane_done_t    [LANES-1:0]     lane_result_done;
  logic              [LANES-1:0]     lane_result_saved_valid;
  logic              [LANES-1:0][TAG_W-1:0] lane_result_saved_tag;
  logic                              result_irq_cpl_valid;
  logic              [RING_W-1:0]    result_irq_cpl_ring;
  logic                              result_csr_cpl_error;
  logic                              result_csr_result_error;
  logic              [AXI_ADDR_W-1:0] result_csr_error_addr;
  logic                              result_csr_job_done;
  logic                              result_csr_malformed;
  logic              [7:0]           result_csr_matches;
  logic                              result_csr_idle;

  logic              [LANES-1:0]     lane_csr_stall;
  logic              [LANES-1:0][2:0] lane_csr_bytes;
  logic              [LANES-1:0]     lane_csr_idle;
  logic              [LANES-1:0]     lane_switch_valid;
  logic              [LANES-1:0][15:0] lane_switch_cycles;

  ppk_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // Error sources
  assign all_csr_err_set[ERR_DESC_READ] = ring_csr_desc_error;
  assign all_csr_err_set[ERR_CPL_WRITE] = result_csr_cpl_error;
  assign all_csr_err_set[ERR_RESULT_WRITE] = result_csr_result_error;
  assign all_csr_err_set[ERR_CTX_READ] = ctx_csr_read_error;
  assign all_csr_err_set[ERR_CTX_WRITE] = ctx_csr_write_error;
  assign all_csr_err_set[ERR_SLOT_LOAD] = rsm_csr_load_error;

  always_comb begin
    all_csr_err_addr = '0;
    if (ring_csr_desc_error) begin
      all_csr_err_addr = ring_csr_error_addr;
    end
    if (rsm_csr_load_error) begin
      all_csr_err_addr = rsm_csr_error_addr;
    end
    if (ctx_csr_read_error || ctx_csr_write_error) begin
      all_csr_err_addr = ctx_csr_error_addr;
    end
    if (result_csr_cpl_error || result_csr_result_error) begin
      all_csr_err_addr = result_csr_error_addr;
    end
  end

  // Performance events
  always_comb begin
    logic [7:0] bytes_sum;
    logic [7:0] stall_sum;
    logic [7:0] cand_sum;
    logic [7:0] confirm_sum;
    logic [7:0] event_sum;
    bytes_sum = '0;
    stall_sum = '0;
    cand_sum = '0;
    confirm_sum = '0;
    event_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      bytes_sum += 8'(lane_csr_bytes[lane]);
      stall_sum += 8'(lane_csr_stall[lane]);
      cand_sum += 8'(verify_csr_candidate[lane]);
      confirm_sum += 8'(verify_csr_confirm[lane]);
      event_sum += 8'(verify_csr_events[lane]);
    end
    all_csr_perf_add = '0;
    all_csr_perf_add[PERF_CYCLES] = 8'd1;
    all_csr_perf_add[PERF_JOBS] = 8'(result_csr_job_done);
    all_csr_perf_add[PERF_BYTES] = bytes_sum;
    all_csr_perf_add[PERF_CANDIDATES] = cand_sum;
    all_csr_perf_add[PERF_CONFIRMS] = confirm_sum;
    all_csr_perf_add[PERF_EVENTS] = event_sum;
    all_csr_perf_add[PERF_MATCHES] = result_csr_matches;
    all_csr_perf_add[PERF_CTX_HITS] = 8'(ctx_csr_hit);
    all_csr_perf_add[PERF_CTX_MISSES] = 8'(ctx_csr_miss);
    all_csr_perf_add[PERF_LANE_STALLS] = stall_sum;
    all_csr_perf_add[PERF_MALFORMED] = 8'(result_csr_malformed);
  end

  assign all_csr_idle = ring_csr_idle && dispatch_csr_idle && axi_csr_idle && dma_csr_idle && ctx_csr_idle &&
                        rsm_csr_idle && verify_csr_idle && result_csr_idle &&
                        (&track_csr_idle) && (&lane_csr_idle);

  ppk_csr u_csr (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .s_axil_awvalid         (s_axil_awvalid),
    .s_axil_awready         (s_axil_awready),
    .s_axil_awaddr          (s_axil_awaddr),
    .s_axil_awprot          (s_axil_awprot),
    .s_axil_wvalid          (s_axil_wvalid),
    .s_axil_wready          (s_axil_wready),
    .s_axil_wdata           (s_axil_wdata),
    .s_axil_wstrb           (s_axil_wstrb),
    .s_axil_bvalid          (s_axil_bvalid),
    .s_axil_bready          (s_axil_bready),
    .s_axil_bresp           (s_axil_bresp),
    .s_axil_arvalid         (s_axil_arvalid),
    .s_axil_arready         (s_axil_arready),
    .s_axil_araddr          (s_axil_araddr),
    .s_axil_arprot          (s_axil_arprot),
    .s_axil_rvalid          (s_axil_rvalid),
    .s_axil_rready          (s_axil_rready),
    .s_axil_rdata           (s_axil_rdata),
    .s_axil_rresp           (s_axil_rresp),
    .csr_all_cfg            (csr_all_cfg),
    .csr_ring_jring_cfg     (csr_ring_jring_cfg),
    .ring_csr_jring_status  (ring_csr_jring_status),
    .csr_all_cring_cfg      (csr_all_cring_cfg),
    .csr_all_cring_clear    (csr_all_cring_clear),
    .result_csr_cring_status(result_csr_cring_status),
    .csr_rsm_slot_cmd       (csr_rsm_slot_cmd),
    .rsm_all_slot_status    (rsm_all_slot_status),
    .csr_ctx_cmd            (csr_ctx_cmd),
    .ctx_csr_cmd_busy       (ctx_csr_cmd_busy),
    .csr_irq_cring_clear    (csr_irq_cring_clear),
    .csr_irq_cring_mask     (csr_irq_cring_mask),
    .irq_csr_cring_pending  (irq_csr_cring_pending),
    .csr_irq_err_active     (csr_irq_err_active),
    .csr_irq_err_line       (csr_irq_err_line),
    .all_csr_err_set        (all_csr_err_set),
    .all_csr_err_addr       (all_csr_err_addr),
    .all_csr_perf_add       (all_csr_perf_add),
    .lane_csr_switch_valid  (lane_csr_switch_valid),
    .lane_csr_switch_cycles (lane_csr_switch_cycles),
    .lane_csr_state         (lane_csr_state),
    .axi_csr_chan_beat      (axi_csr_chan_beat),
    .all_csr_idle           (all_csr_idle)
  );

  ppk_irq u_irq (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .csr_all_cring_cfg    (csr_all_cring_cfg),
    .csr_irq_cring_clear  (csr_irq_cring_clear),
    .csr_irq_cring_mask   (csr_irq_cring_mask),
    .irq_csr_cring_pending(irq_csr_cring_pending),
    .csr_irq_err_active   (csr_irq_err_active),
    .csr_irq_err_line     (csr_irq_err_line),
    .result_irq_cpl_valid (result_irq_cpl_valid),
    .result_irq_cpl_ring  (result_irq_cpl_ring),
    .irq                  (irq)
  );

  ppk_ring_fetch u_ring_fetch (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .csr_all_cfg             (csr_all_cfg),
    .csr_ring_jring_cfg      (csr_ring_jring_cfg),
    .ring_csr_jring_status   (ring_csr_jring_status),
    .ring_csr_desc_error     (ring_csr_desc_error),
    .ring_csr_error_addr     (ring_csr_error_addr),
    .ring_axi_rd_req_valid   (client_axi_rd_req_valid[RD_RING]),
    .axi_ring_rd_req_ready   (axi_client_rd_req_ready[RD_RING]),
    .ring_axi_rd_req         (client_axi_rd_req[RD_RING]),
    .axi_ring_rd_resp_valid  (axi_client_rd_resp_valid[RD_RING]),
    .ring_axi_rd_resp_ready  (client_axi_rd_resp_ready[RD_RING]),
    .axi_ring_rd_resp        (axi_client_rd_resp),
    .rsm_all_slot_status     (rsm_all_slot_status),
    .ring_rsm_ref_inc        (ring_rsm_ref_inc),
    .ring_dispatch_desc_valid(ring_dispatch_desc_valid),
    .dispatch_ring_desc_ready(dispatch_ring_desc_ready),
    .ring_dispatch_desc      (ring_dispatch_desc),
    .dispatch_ring_window_pop(dispatch_ring_window_pop),
    .ring_csr_idle           (ring_csr_idle)
  );

  ppk_dispatch u_dispatch (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .csr_ring_jring_cfg           (csr_ring_jring_cfg),
    .csr_all_cring_cfg            (csr_all_cring_cfg),
    .csr_all_cring_clear          (csr_all_cring_clear),
    .ring_dispatch_desc_valid     (ring_dispatch_desc_valid),
    .dispatch_ring_desc_ready     (dispatch_ring_desc_ready),
    .ring_dispatch_desc           (ring_dispatch_desc),
    .dispatch_ring_window_pop     (dispatch_ring_window_pop),
    .dispatch_lane_job_valid      (dispatch_lane_job_valid),
    .lane_dispatch_job_ready      (lane_dispatch_job_ready),
    .lane_dispatch_banks          (lane_dispatch_banks),
    .dispatch_all_job             (dispatch_all_job),
    .dispatch_dma_job_valid       (dispatch_dma_job_valid),
    .dma_dispatch_job_ready       (dma_dispatch_job_ready),
    .dispatch_ctx_load_valid      (dispatch_ctx_load_valid),
    .ctx_dispatch_load_ready      (ctx_dispatch_load_ready),
    .dispatch_result_job_valid    (dispatch_result_job_valid),
    .result_dispatch_job_ready    (result_dispatch_job_ready),
    .result_dispatch_release_valid(result_dispatch_release_valid),
    .result_dispatch_release_tag  (result_dispatch_release_tag),
    .dispatch_csr_idle            (dispatch_csr_idle)
  );

  ppk_axi_mgr u_axi_mgr (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .client_axi_rd_req_valid (client_axi_rd_req_valid),
    .axi_client_rd_req_ready (axi_client_rd_req_ready),
    .client_axi_rd_req       (client_axi_rd_req),
    .axi_client_rd_resp_valid(axi_client_rd_resp_valid),
    .client_axi_rd_resp_ready(client_axi_rd_resp_ready),
    .axi_client_rd_resp      (axi_client_rd_resp),
    .client_axi_wr_req_valid (client_axi_wr_req_valid),
    .axi_client_wr_req_ready (axi_client_wr_req_ready),
    .client_axi_wr_req       (client_axi_wr_req),
    .client_axi_wr_data_valid(client_axi_wr_data_valid),
    .axi_client_wr_data_ready(axi_client_wr_data_ready),
    .client_axi_wr_data      (client_axi_wr_data),
    .axi_client_wr_resp_valid(axi_client_wr_resp_valid),
    .client_axi_wr_resp_ready(client_axi_wr_resp_ready),
    .axi_client_wr_resp      (axi_client_wr_resp),
    .axi_csr_idle            (axi_csr_idle),
    .axi_csr_chan_beat       (axi_csr_chan_beat),
    .m_axi_awvalid           (m_axi_awvalid),
    .m_axi_awready           (m_axi_awready),
    .m_axi_awid              (m_axi_awid),
    .m_axi_awaddr            (m_axi_awaddr),
    .m_axi_awlen             (m_axi_awlen),
    .m_axi_awsize            (m_axi_awsize),
    .m_axi_awburst           (m_axi_awburst),
    .m_axi_awcache           (m_axi_awcache),
    .m_axi_awprot            (m_axi_awprot),
    .m_axi_wvalid            (m_axi_wvalid),
    .m_axi_wready            (m_axi_wready),
    .m_axi_wdata             (m_axi_wdata),
    .m_axi_wstrb             (m_axi_wstrb),
    .m_axi_wlast             (m_axi_wlast),
    .m_axi_bvalid            (m_axi_bvalid),
    .m_axi_bready            (m_axi_bready),
    .m_axi_bid               (m_axi_bid),
    .m_axi_bresp             (m_axi_bresp),
    .m_axi_arvalid           (m_axi_arvalid),
    .m_axi_arready           (m_axi_arready),
    .m_axi_arid              (m_axi_arid),
    .m_axi_araddr            (m_axi_araddr),
    .m_axi_arlen             (m_axi_arlen),
    .m_axi_arsize            (m_axi_arsize),
    .m_axi_arburst           (m_axi_arburst),
    .m_axi_arcache           (m_axi_arcache),
    .m_axi_arprot            (m_axi_arprot),
    .m_axi_rvalid            (m_axi_rvalid),
    .m_axi_rready            (m_axi_rready),
    .m_axi_rid               (m_axi_rid),
    .m_axi_rdata             (m_axi_rdata),
    .m_axi_rresp             (m_axi_rresp),
    .m_axi_rlast             (m_axi_rlast)
  );

  // Read requests of every client, for the DMA's view of the read data channel
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_rd_fire
    assign client_rd_req_fire[client] = client_axi_rd_req_valid[client] &&
                                        axi_client_rd_req_ready[client];
    assign client_rd_req_len[client] = client_axi_rd_req[client].len;
  end

  ppk_dma u_dma (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .csr_all_cfg           (csr_all_cfg),
    .dispatch_dma_job_valid(dispatch_dma_job_valid),
    .dma_dispatch_job_ready(dma_dispatch_job_ready),
    .dispatch_all_job      (dispatch_all_job),
    .dma_axi_rd_req_valid  (client_axi_rd_req_valid[RD_DMA]),
    .axi_dma_rd_req_ready  (axi_client_rd_req_ready[RD_DMA]),
    .dma_axi_rd_req        (client_axi_rd_req[RD_DMA]),
    .axi_dma_rd_resp_valid (axi_client_rd_resp_valid[RD_DMA]),
    .dma_axi_rd_resp_ready (client_axi_rd_resp_ready[RD_DMA]),
    .axi_dma_rd_resp       (axi_client_rd_resp),
    .dma_lane_payload_valid(dma_lane_payload_valid),
    .lane_dma_payload_ready(lane_dma_payload_ready),
    .dma_lane_payload      (dma_lane_payload),
    .lane_dma_beat_consumed(lane_dma_beat_consumed),
    .lane_dma_abort        (lane_dma_abort),
    .lane_dma_pace_hold    (lane_dma_pace_hold),
    .client_rd_req_fire    (client_rd_req_fire),
    .client_rd_req_len     (client_rd_req_len),
    .dma_csr_idle          (dma_csr_idle)
  );

  ppk_ctx_mgr u_ctx_mgr (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .csr_all_cfg            (csr_all_cfg),
    .csr_ctx_cmd            (csr_ctx_cmd),
    .ctx_csr_cmd_busy       (ctx_csr_cmd_busy),
    .dispatch_ctx_load_valid(dispatch_ctx_load_valid),
    .ctx_dispatch_load_ready(ctx_dispatch_load_ready),
    .dispatch_all_job       (dispatch_all_job),
    .ctx_axi_rd_req_valid   (client_axi_rd_req_valid[RD_CTX]),
    .axi_ctx_rd_req_ready   (axi_client_rd_req_ready[RD_CTX]),
    .ctx_axi_rd_req         (client_axi_rd_req[RD_CTX]),
    .axi_ctx_rd_resp_valid  (axi_client_rd_resp_valid[RD_CTX]),
    .ctx_axi_rd_resp_ready  (client_axi_rd_resp_ready[RD_CTX]),
    .axi_ctx_rd_resp        (axi_client_rd_resp),
    .ctx_axi_wr_req_valid   (client_axi_wr_req_valid[WR_CTX]),
    .axi_ctx_wr_req_ready   (axi_client_wr_req_ready[WR_CTX]),
    .ctx_axi_wr_req         (client_axi_wr_req[WR_CTX]),
    .ctx_axi_wr_data_valid  (client_axi_wr_data_valid[WR_CTX]),
    .axi_ctx_wr_data_ready  (axi_client_wr_data_ready[WR_CTX]),
    .ctx_axi_wr_data        (client_axi_wr_data[WR_CTX]),
    .axi_ctx_wr_resp_valid  (axi_client_wr_resp_valid[WR_CTX]),
    .ctx_axi_wr_resp_ready  (client_axi_wr_resp_ready[WR_CTX]),
    .axi_ctx_wr_resp        (axi_client_wr_resp),
    .ctx_lane_load_valid    (ctx_lane_load_valid),
    .lane_ctx_load_ready    (lane_ctx_load_ready),
    .ctx_lane_load          (ctx_lane_load),
    .lane_ctx_save_req_valid(lane_ctx_save_req_valid),
    .ctx_lane_save_req_ready(ctx_lane_save_req_ready),
    .lane_ctx_save_req      (lane_ctx_save_req),
    .lane_ctx_save_valid    (lane_ctx_save_valid),
    .ctx_lane_save_ready    (ctx_lane_save_ready),
    .lane_ctx_save          (lane_ctx_save),
    .ctx_lane_save_done     (ctx_lane_save_done),
    .ctx_lane_known_valid   (ctx_lane_known_valid),
    .ctx_lane_known_tag     (ctx_lane_known_tag),
    .ctx_rsm_ref_inc        (ctx_rsm_ref_inc),
    .ctx_rsm_ref_dec        (ctx_rsm_ref_dec),
    .ctx_csr_read_error     (ctx_csr_read_error),
    .ctx_csr_write_error    (ctx_csr_write_error),
    .ctx_csr_error_addr     (ctx_csr_error_addr),
    .ctx_csr_hit            (ctx_csr_hit),
    .ctx_csr_miss           (ctx_csr_miss),
    .ctx_csr_idle           (ctx_csr_idle)
  );

  ppk_rsm u_rsm (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .csr_rsm_slot_cmd         (csr_rsm_slot_cmd),
    .rsm_all_slot_status      (rsm_all_slot_status),
    .rsm_axi_rd_req_valid     (client_axi_rd_req_valid[RD_RSM]),
    .axi_rsm_rd_req_ready     (axi_client_rd_req_ready[RD_RSM]),
    .rsm_axi_rd_req           (client_axi_rd_req[RD_RSM]),
    .axi_rsm_rd_resp_valid    (axi_client_rd_resp_valid[RD_RSM]),
    .rsm_axi_rd_resp_ready    (client_axi_rd_resp_ready[RD_RSM]),
    .axi_rsm_rd_resp          (axi_client_rd_resp),
    .rsm_verify_store_wr_valid(rsm_verify_store_wr_valid),
    .verify_rsm_store_wr_ready(verify_rsm_store_wr_ready),
    .rsm_verify_store_wr      (rsm_verify_store_wr),
    .rsm_verify_layout        (rsm_verify_layout),
    .lane_rsm_fill_req_valid  (lane_rsm_fill_req_valid),
    .rsm_lane_fill_req_ready  (rsm_lane_fill_req_ready),
    .lane_rsm_fill_req        (lane_rsm_fill_req),
    .rsm_lane_table_wr_valid  (rsm_lane_table_wr_valid),
    .rsm_lane_table_wr        (rsm_lane_table_wr),
    .ring_rsm_ref_inc         (ring_rsm_ref_inc),
    .result_rsm_ref_dec       (result_rsm_ref_dec),
    .ctx_rsm_ref_inc          (ctx_rsm_ref_inc),
    .ctx_rsm_ref_dec          (ctx_rsm_ref_dec),
    .rsm_csr_load_error       (rsm_csr_load_error),
    .rsm_csr_error_addr       (rsm_csr_error_addr),
    .rsm_csr_idle             (rsm_csr_idle)
  );

  ppk_result u_result (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .csr_all_cfg                  (csr_all_cfg),
    .csr_all_cring_cfg            (csr_all_cring_cfg),
    .csr_all_cring_clear          (csr_all_cring_clear),
    .result_csr_cring_status      (result_csr_cring_status),
    .dispatch_result_job_valid    (dispatch_result_job_valid),
    .result_dispatch_job_ready    (result_dispatch_job_ready),
    .dispatch_all_job             (dispatch_all_job),
    .track_result_match_valid     (track_result_match_valid),
    .result_track_match_ready     (result_track_match_ready),
    .track_result_match           (track_result_match),
    .lane_result_done_valid       (lane_result_done_valid),
    .result_lane_done_ready       (result_lane_done_ready),
    .lane_result_done             (lane_result_done),
    .lane_result_saved_valid      (lane_result_saved_valid),
    .lane_result_saved_tag        (lane_result_saved_tag),
    .result_axi_wr_req_valid      (client_axi_wr_req_valid[WR_RESULT]),
    .axi_result_wr_req_ready      (axi_client_wr_req_ready[WR_RESULT]),
    .result_axi_wr_req            (client_axi_wr_req[WR_RESULT]),
    .result_axi_wr_data_valid     (client_axi_wr_data_valid[WR_RESULT]),
    .axi_result_wr_data_ready     (axi_client_wr_data_ready[WR_RESULT]),
    .result_axi_wr_data           (client_axi_wr_data[WR_RESULT]),
    .axi_result_wr_resp_valid     (axi_client_wr_resp_valid[WR_RESULT]),
    .result_axi_wr_resp_ready     (client_axi_wr_resp_ready[WR_RESULT]),
    .axi_result_wr_resp           (axi_client_wr_resp),
    .result_dispatch_release_valid(result_dispatch_release_valid),
    .result_dispatch_release_tag  (result_dispatch_release_tag),
    .result_rsm_ref_dec           (result_rsm_ref_dec),
    .result_irq_cpl_valid         (result_irq_cpl_valid),
    .result_irq_cpl_ring          (result_irq_cpl_ring),
    .result_csr_cpl_error         (result_csr_cpl_error),
    .result_csr_result_error      (result_csr_result_error),
    .result_csr_error_addr        (result_csr_error_addr),
    .result_csr_job_done          (result_csr_job_done),
    .result_csr_malformed         (result_csr_malformed),
    .result_csr_matches           (result_csr_matches),
    .result_csr_idle              (result_csr_idle)
  );

  ppk_verify u_verify (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .rsm_verify_store_wr_valid(rsm_verify_store_wr_valid),
    .verify_rsm_store_wr_ready(verify_rsm_store_wr_ready),
    .rsm_verify_store_wr      (rsm_verify_store_wr),
    .rsm_verify_layout        (rsm_verify_layout),
    .lane_verify_cand_valid   (lane_verify_cand_valid),
    .verify_lane_cand_ready   (verify_lane_cand_ready),
    .lane_verify_cand         (lane_verify_cand),
    .lane_verify_watermark    (lane_verify_watermark),
    .verify_lane_hist_valid   (verify_lane_hist_valid),
    .verify_lane_hist_pos     (verify_lane_hist_pos),
    .lane_verify_hist_data    (lane_verify_hist_data),
    .lane_verify_hist_folded  (lane_verify_hist_folded),
    .lane_verify_hist_len     (lane_verify_hist_len),
    .verify_lane_hold_valid   (verify_lane_hold_valid),
    .verify_lane_hold_pos     (verify_lane_hold_pos),
    .verify_track_event_valid (verify_track_event_valid),
    .track_verify_event_ready (track_verify_event_ready),
    .verify_track_event       (verify_track_event),
    .verify_track_watermark   (verify_track_watermark),
    .verify_lane_event_wait   (verify_lane_event_wait),
    .verify_csr_candidate     (verify_csr_candidate),
    .verify_csr_confirm       (verify_csr_confirm),
    .verify_csr_events        (verify_csr_events),
    .verify_csr_idle          (verify_csr_idle)
  );

  // Switch time from the lanes, the largest reported in a cycle
  always_comb begin
    lane_csr_switch_valid = 1'b0;
    lane_csr_switch_cycles = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_switch_valid[lane] && (lane_switch_cycles[lane] > lane_csr_switch_cycles)) begin
        lane_csr_switch_valid = 1'b1;
        lane_csr_switch_cycles = lane_switch_cycles[lane];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ppk_lane #(
      .LANE_INDEX(lane)
    ) u_lane (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .csr_all_cfg              (csr_all_cfg),
      .dispatch_lane_job_valid  (dispatch_lane_job_valid[lane]),
      .lane_dispatch_job_ready  (lane_dispatch_job_ready[lane]),
      .dispatch_all_job         (dispatch_all_job),
      .lane_dispatch_banks      (lane_dispatch_banks[lane]),
      .dma_lane_payload_valid   (dma_lane_payload_valid[lane]),
      .lane_dma_payload_ready   (lane_dma_payload_ready[lane]),
      .dma_lane_payload         (dma_lane_payload[lane]),
      .lane_dma_beat_consumed   (lane_dma_beat_consumed[lane]),
      .lane_dma_abort           (lane_dma_abort[lane]),
      .lane_dma_pace_hold       (lane_dma_pace_hold[lane]),
      .ctx_lane_load_valid      (ctx_lane_load_valid[lane]),
      .lane_ctx_load_ready      (lane_ctx_load_ready[lane]),
      .ctx_lane_load            (ctx_lane_load[lane]),
      .lane_ctx_save_req_valid  (lane_ctx_save_req_valid[lane]),
      .ctx_lane_save_req_ready  (ctx_lane_save_req_ready[lane]),
      .lane_ctx_save_req        (lane_ctx_save_req[lane]),
      .lane_ctx_save_valid      (lane_ctx_save_valid[lane]),
      .ctx_lane_save_ready      (ctx_lane_save_ready[lane]),
      .lane_ctx_save            (lane_ctx_save[lane]),
      .ctx_lane_save_done       (ctx_lane_save_done[lane]),
      .ctx_lane_known_valid     (ctx_lane_known_valid[lane]),
      .ctx_lane_known_tag       (ctx_lane_known_tag),
      .lane_rsm_fill_req_valid  (lane_rsm_fill_req_valid[lane]),
      .rsm_lane_fill_req_ready  (rsm_lane_fill_req_ready[lane]),
      .lane_rsm_fill_req        (lane_rsm_fill_req[lane]),
      .rsm_lane_table_wr_valid  (rsm_lane_table_wr_valid[lane]),
      .rsm_lane_table_wr        (rsm_lane_table_wr),
      .lane_verify_cand_valid   (lane_verify_cand_valid[lane]),
      .verify_lane_cand_ready   (verify_lane_cand_ready[lane]),
      .lane_verify_cand         (lane_verify_cand[lane]),
      .lane_verify_watermark    (lane_verify_watermark[lane]),
      .verify_lane_hist_valid   (verify_lane_hist_valid[lane]),
      .verify_lane_hist_pos     (verify_lane_hist_pos[lane]),
      .lane_verify_hist_data    (lane_verify_hist_data[lane]),
      .lane_verify_hist_folded  (lane_verify_hist_folded[lane]),
      .lane_verify_hist_len     (lane_verify_hist_len[lane]),
      .verify_lane_hold_valid   (verify_lane_hold_valid[lane]),
      .verify_lane_hold_pos     (verify_lane_hold_pos[lane]),
      .verify_lane_event_wait   (verify_lane_event_wait[lane]),
      .lane_track_job_valid     (lane_track_job_valid[lane]),
      .track_lane_job_ready     (track_lane_job_ready[lane]),
      .lane_track_job           (lane_track_job[lane]),
      .lane_track_class_valid   (lane_track_class_valid[lane]),
      .track_lane_class_ready   (track_lane_class_ready[lane]),
      .lane_track_class         (lane_track_class[lane]),
      .lane_track_ctx_valid     (lane_track_ctx_valid[lane]),
      .track_lane_ctx_ready     (track_lane_ctx_ready[lane]),
      .lane_track_ctx           (lane_track_ctx[lane]),
      .lane_track_save_req_valid(lane_track_save_req_valid[lane]),
      .track_lane_save_req_ready(track_lane_save_req_ready[lane]),
      .lane_track_save_tag      (lane_track_save_tag[lane]),
      .track_lane_save_valid    (track_lane_save_valid[lane]),
      .lane_track_save_ready    (lane_track_save_ready[lane]),
      .track_lane_save          (track_lane_save[lane]),
      .track_lane_save_count    (track_lane_save_count[lane]),
      .track_lane_save_decided  (track_lane_save_decided[lane]),
      .track_lane_save_dropped  (track_lane_save_dropped[lane]),
      .track_lane_done_valid    (track_lane_done_valid[lane]),
      .lane_track_done_ready    (lane_track_done_ready[lane]),
      .track_lane_done          (track_lane_done[lane]),
      .track_lane_mark_wait     (track_lane_mark_wait[lane]),
      .lane_result_done_valid   (lane_result_done_valid[lane]),
      .result_lane_done_ready   (result_lane_done_ready[lane]),
      .lane_result_done         (lane_result_done[lane]),
      .lane_csr_switch_valid    (lane_switch_valid[lane]),
      .lane_csr_switch_cycles   (lane_switch_cycles[lane]),
      .lane_csr_stall           (lane_csr_stall[lane]),
      .lane_csr_bytes           (lane_csr_bytes[lane]),
      .lane_csr_idle            (lane_csr_idle[lane]),
      .lane_csr_state           (lane_csr_state[lane]),
      .lane_result_saved_valid  (lane_result_saved_valid[lane]),
      .lane_result_saved_tag    (lane_result_saved_tag[lane])
    );

    ppk_track #(
      .LANE_INDEX(lane)
    ) u_track (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .lane_track_job_valid     (lane_track_job_valid[lane]),
      .track_lane_job_ready     (track_lane_job_ready[lane]),
      .lane_track_job           (lane_track_job[lane]),
      .lane_track_class_valid   (lane_track_class_valid[lane]),
      .track_lane_class_ready   (track_lane_class_ready[lane]),
      .lane_track_class         (lane_track_class[lane]),
      .lane_track_ctx_valid     (lane_track_ctx_valid[lane]),
      .track_lane_ctx_ready     (track_lane_ctx_ready[lane]),
      .lane_track_ctx           (lane_track_ctx[lane]),
      .lane_track_save_req_valid(lane_track_save_req_valid[lane]),
      .track_lane_save_req_ready(track_lane_save_req_ready[lane]),
      .lane_track_save_tag      (lane_track_save_tag[lane]),
      .track_lane_save_valid    (track_lane_save_valid[lane]),
      .lane_track_save_ready    (lane_track_save_ready[lane]),
      .track_lane_save          (track_lane_save[lane]),
      .track_lane_save_count    (track_lane_save_count[lane]),
      .track_lane_save_decided  (track_lane_save_decided[lane]),
      .track_lane_save_dropped  (track_lane_save_dropped[lane]),
      .track_lane_done_valid    (track_lane_done_valid[lane]),
      .lane_track_done_ready    (lane_track_done_ready[lane]),
      .track_lane_done          (track_lane_done[lane]),
      .track_lane_mark_wait     (track_lane_mark_wait[lane]),
      .verify_track_event_valid (verify_track_event_valid[lane]),
      .track_verify_event_ready (track_verify_event_ready[lane]),
      .verify_track_event       (verify_track_event[lane]),
      .verify_track_watermark   (verify_track_watermark[lane]),
      .track_result_match_valid (track_result_match_valid[lane]),
      .result_track_match_ready (result_track_match_ready[lane]),
      .track_result_match       (track_result_match[lane]),
      .track_csr_idle           (track_csr_idle[lane])
    );
  end

endmodule
