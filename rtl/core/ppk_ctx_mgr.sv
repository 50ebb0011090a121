// Flow context manager

module ppk_ctx_mgr
  import ppk_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  ppk_cfg_t     csr_all_cfg,
    input  ppk_ctx_cmd_t csr_ctx_cmd,
    output logic         ctx_csr_cmd_busy,

    // Dispatch
    input  logic     dispatch_ctx_load_valid,
    output logic     ctx_dispatch_load_ready,
    input  ppk_job_t dispatch_all_job,

    // Manager port
    output logic         ctx_axi_rd_req_valid,
    input  logic         axi_ctx_rd_req_ready,
    output ppk_rd_req_t  ctx_axi_rd_req,
    input  logic         axi_ctx_rd_resp_valid,
    output logic         ctx_axi_rd_resp_ready,
    input  ppk_rd_resp_t axi_ctx_rd_resp,
    output logic         ctx_axi_wr_req_valid,
    input  logic         axi_ctx_wr_req_ready,
    output ppk_wr_req_t  ctx_axi_wr_req,
    output logic         ctx_axi_wr_data_valid,
    input  logic         axi_ctx_wr_data_ready,
    output ppk_wr_data_t ctx_axi_wr_data,
    input  logic         axi_ctx_wr_resp_valid,
    output logic         ctx_axi_wr_resp_ready,
    input  ppk_wr_resp_t axi_ctx_wr_resp,

    // Lanes
    output logic          [LANES-1:0] ctx_lane_load_valid,
    input  logic          [LANES-1:0] lane_ctx_load_ready,
    output ppk_ctx_beat_t [LANES-1:0] ctx_lane_load,
    input  logic          [LANES-1:0] lane_ctx_save_req_valid,
    output logic          [LANES-1:0] ctx_lane_save_req_ready,
    input  ppk_save_req_t [LANES-1:0] lane_ctx_save_req,
    input  logic          [LANES-1:0] lane_ctx_save_valid,
    output logic          [LANES-1:0] ctx_lane_save_ready,
    input  ppk_ctx_beat_t [LANES-1:0] lane_ctx_save,
    output logic          [LANES-1:0] ctx_lane_save_done,
    output logic          [LANES-1:0] ctx_lane_known_valid,
    output logic          [TAG_W-1:0] ctx_lane_known_tag,

    // Slot references, errors and counters
    output ppk_slot_ref_t                  ctx_rsm_ref_inc,
    output ppk_slot_ref_t                  ctx_rsm_ref_dec,
    output logic                           ctx_csr_read_error,
    output logic                           ctx_csr_write_error,
    output logic          [AXI_ADDR_W-1:0] ctx_csr_error_addr,
    output logic                           ctx_csr_hit,
    output logic                           ctx_csr_miss,
    output logic                           ctx_csr_idle
);

  localparam int unsigned ENTRIES = CTX_CACHE_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = ENTRIES * CTX_BEATS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned COUNT_W = CTX_BEAT_W + 1;
  localparam int unsigned ENTRY_BEATS_W = CTX_BEAT_W;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned PORTS = 2 * LANES + 2;
  localparam int unsigned FILL_PORT = 0;
  localparam int unsigned SAVE_PORT = 1;
  localparam int unsigned LOAD_PORT = 1 + LANES;
  localparam int unsigned WB_PORT = 1 + 2 * LANES;
  localparam int unsigned CLEAN_RESERVE = 2 * LANES * LANE_QUEUE;
  localparam int unsigned DIRTY_LIMIT = ENTRIES - CLEAN_RESERVE;
  localparam int unsigned STREAM_DEPTH = LANE_QUEUE;

  typedef logic [ENTRY_W-1:0] entry_index_t;

  typedef struct packed {
    entry_index_t     entry;
    logic             none;
    logic [TAG_W-1:0] tag;
    logic             flow_start;
  } ppk_ctx_stream_t;

  // Entry state
  logic            [   ENTRIES-1:0]                    entry_present;
  logic            [   ENTRIES-1:0][       FLOW_W-1:0] entry_flow;
  logic            [   ENTRIES-1:0]                    entry_pinned;
  logic            [   ENTRIES-1:0]                    entry_dirty;
  logic            [   ENTRIES-1:0]                    entry_filling;
  logic            [   ENTRIES-1:0]                    entry_fill_error;
  logic            [   ENTRIES-1:0][   CTX_BEAT_W-1:0] entry_fail_low;
  logic            [   ENTRIES-1:0]                    entry_wb_busy;
  logic            [   ENTRIES-1:0]                    entry_wb_reading;
  logic            [   ENTRIES-1:0]                    entry_saving;
  logic            [   ENTRIES-1:0]                    entry_hdr_valid;
  logic            [   ENTRIES-1:0][       SLOT_W-1:0] entry_slot;
  logic            [   ENTRIES-1:0][ENTRY_BEATS_W-1:0] entry_beats;
  logic            [   ENTRIES-1:0]                    entry_live;
  logic            [   ENTRIES-1:0]                    entry_dirty_set;
  logic                                                victim_found;
  entry_index_t                                        victim_entry;
  logic                                                no_victim;
  logic                                                wb_pick_found;
  entry_index_t                                        wb_pick_entry;

  // Lookup
  logic                                                lookup_busy;
  logic                                                lookup_done;
  logic            [    FLOW_W-1:0]                    lookup_flow;
  logic                                                cmd_lookup_fire;
  logic                                                pin_fire;
  logic                                                alloc_fire;
  entry_index_t                                        alloc_entry;
  logic                                                mark_fire;
  logic                                                mark_dec;
  entry_index_t                                        hit_entry;
  logic                                                age_tick;
  logic                                                hit_pulse;
  logic                                                miss_pulse;
  entry_index_t    [  JOB_TAGS-1:0]                    pin_entry;
  logic            [  JOB_TAGS-1:0]                    pin_none;

  // Fill engine
  logic                                                fill_alloc_ready;
  logic                                                fill_done_valid;
  entry_index_t                                        fill_done_entry;
  logic                                                fill_done_error;
  logic            [CTX_BEAT_W-1:0]                    fill_done_fail_low;
  logic                                                fill_read_error;
  logic            [AXI_ADDR_W-1:0]                    fill_done_addr;
  logic                                                fill_head_valid;
  entry_index_t                                        fill_head_entry;
  logic                                                fill_head_error;
  ppk_ctx_hdr_t                                        fill_head_header;
  logic            [CTX_FILL_SLOTS-1:0]                fill_slot_busy;
  entry_index_t    [CTX_FILL_SLOTS-1:0]                fill_slot_entry;
  logic            [CTX_FILL_SLOTS-1:0][CTX_BEATS-1:0] fill_slot_landed;
  logic            [CTX_FILL_SLOTS-1:0]                fill_slot_error;
  logic            [CTX_FILL_SLOTS-1:0][CTX_BEAT_W-1:0] fill_slot_fail_low;
  logic            [CTX_FILL_SLOTS-1:0]                fill_slot_muted;
  logic            [   ENTRIES-1:0]                    entry_head_landed;
  logic                                                fill_idle;

  // Write-back engine
  logic                                                wb_start_valid;
  logic                                                wb_start_ready;
  logic                                                wb_start_fire;
  entry_index_t                                        wb_start_entry;
  logic                                                wb_read_done_valid;
  entry_index_t                                        wb_read_done_entry;
  logic                                                wb_done_valid;
  entry_index_t                                        wb_done_entry;
  logic                                                wb_done_error;
  logic            [AXI_ADDR_W-1:0]                    wb_done_addr;
  logic                                                wb_idle;
  logic            [     ENTRY_W:0]                    dirty_count_q;
  logic                                                pressure_q;

  // Bank ports
  logic            [     PORTS-1:0]                    port_valid;
  logic            [     PORTS-1:0]                    port_write;
  logic            [     PORTS-1:0][       BANK_W-1:0] port_bank;
  logic            [     PORTS-1:0][  BANK_ADDR_W-1:0] port_addr;
  logic            [     PORTS-1:0][       WORD_W-1:0] port_data;
  logic            [     PORTS-1:0]                    port_grant;
  logic            [     BANKS-1:0][       WORD_W-1:0] bank_read_data;

  // Lane streams and saves
  logic            [     LANES-1:0]                    stream_push;
  logic            [     LANES-1:0]                    stream_in_ready;
  logic            [     LANES-1:0]                    stream_valid;
  logic            [     LANES-1:0]                    stream_pop;
  ppk_ctx_stream_t [     LANES-1:0]                    stream_head;
  ppk_ctx_stream_t                                     stream_in;
  logic            [     LANES-1:0]                    load_idle;
  logic            [     LANES-1:0]                    save_accept;
  entry_index_t    [     LANES-1:0]                    save_entry;
  logic            [     LANES-1:0]                    save_none;
  logic            [     LANES-1:0]                    save_mute;
  entry_index_t    [     LANES-1:0]                    save_req_entry;
  logic            [     LANES-1:0]                    save_req_none;
  logic            [     LANES-1:0]                    save_idle;
  logic            [     LANES-1:0]                    commit_valid;
  logic            [     LANES-1:0]                    commit_grant;
  ppk_save_kind_e  [     LANES-1:0]                    commit_kind;
  ppk_ctx_hdr_t    [     LANES-1:0]                    commit_header;
  logic                                                commit_fire;
  logic                                                commit_apply;
  entry_index_t                                        commit_entry;
  ppk_save_kind_e                                      commit_kind_sel;
  ppk_ctx_hdr_t                                        commit_header_sel;

  // Commands
  logic            [    FLOW_W-1:0]                    cmd_flow;
  entry_index_t                                        cmd_entry;
  logic                                                cmd_hold_flow;
  logic                                                cmd_hold_all;
  logic                                                cmd_unpin;
  logic                                                cmd_free;
  logic                                                cmd_idle;
  logic                                                cmd_wb_valid;
  logic                                                flush_wb_valid;
  entry_index_t                                        cmd_wb_entry;

  // Registered outputs
  logic                                                read_error_q;
  logic                                                write_error_q;
  logic            [AXI_ADDR_W-1:0]                    error_addr_q;
  logic                                                hit_q_pulse;
  logic            [AXI_ADDR_W-1:0]                    ctx_base_q;
  logic                                                miss_q_pulse;
  logic            [     LANES-1:0]                    known_valid_q;
  logic            [     TAG_W-1:0]                    known_tag_q;
  logic                                                release_valid;
  logic            [    SLOT_W-1:0]                    release_slot;
  logic            [     LANES-1:0]                    save_mute_write;

  // Keep the context base in a flop, away from the address adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_base_q <= '0;
    end else begin
      ctx_base_q <= csr_all_cfg.ctx_base;
    end
  end

  // Entry table with the victim and write-back picks
  ppk_ctx_table #(
      .ENTRIES(ENTRIES),
      .AGE_W  (AGE_W)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_all_cfg       (csr_all_cfg),
      .age_tick          (age_tick),
      .alloc_valid       (alloc_fire),
      .alloc_entry       (alloc_entry),
      .alloc_flow        (lookup_flow),
      .pin_valid         (pin_fire),
      .mark_valid        (mark_fire),
      .hit_entry         (hit_entry),
      .fill_head_valid   (fill_head_valid),
      .fill_head_entry   (fill_head_entry),
      .fill_head_error   (fill_head_error),
      .fill_head_header  (fill_head_header),
      .fill_done_valid   (fill_done_valid),
      .fill_done_entry   (fill_done_entry),
      .fill_done_error   (fill_done_error),
      .fill_done_fail_low(fill_done_fail_low),
      .wb_start_fire     (wb_start_fire),
      .wb_start_entry    (wb_start_entry),
      .wb_read_done_valid(wb_read_done_valid),
      .wb_read_done_entry(wb_read_done_entry),
      .wb_done_valid     (wb_done_valid),
      .wb_done_entry     (wb_done_entry),
      .wb_done_error     (wb_done_error),
      .cmd_unpin         (cmd_unpin),
      .cmd_free          (cmd_free),
      .cmd_entry         (cmd_entry),
      .save_accept       (save_accept),
      .save_req_entry    (save_req_entry),
      .save_req_none     (save_req_none),
      .commit_apply      (commit_apply),
      .commit_entry      (commit_entry),
      .commit_kind       (commit_kind_sel),
      .commit_header     (commit_header_sel),
      .release_valid     (release_valid),
      .release_slot      (release_slot),
      .entry_present     (entry_present),
      .entry_flow        (entry_flow),
      .entry_pinned      (entry_pinned),
      .entry_dirty       (entry_dirty),
      .entry_filling     (entry_filling),
      .entry_head_landed (entry_head_landed),
      .entry_fill_error  (entry_fill_error),
      .entry_fail_low    (entry_fail_low),
      .entry_wb_busy     (entry_wb_busy),
      .entry_wb_reading  (entry_wb_reading),
      .entry_saving      (entry_saving),
      .entry_hdr_valid   (entry_hdr_valid),
      .entry_slot        (entry_slot),
      .entry_beats       (entry_beats),
      .entry_live        (entry_live),
      .entry_dirty_set   (entry_dirty_set),
      .victim_found      (victim_found),
      .victim_entry      (victim_entry),
      .no_victim         (no_victim),
      .wb_pick_found     (wb_pick_found),
      .wb_pick_entry     (wb_pick_entry)
  );

  // Look up each load and invalidation
  ppk_ctx_lookup #(
      .ENTRIES(ENTRIES)
  ) u_lookup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dispatch_ctx_load_valid(dispatch_ctx_load_valid),
      .ctx_dispatch_load_ready(ctx_dispatch_load_ready),
      .dispatch_all_job       (dispatch_all_job),
      .cmd_lookup_valid       (cmd_lookup_fire),
      .cmd_flow               (cmd_flow),
      .cmd_hold_flow          (cmd_hold_flow),
      .cmd_hold_all           (cmd_hold_all),
      .cmd_free               (cmd_free),
      .entry_present          (entry_present),
      .entry_flow             (entry_flow),
      .entry_pinned           (entry_pinned),
      .entry_filling          (entry_filling),
      .entry_saving           (entry_saving),
      .entry_live             (entry_live),
      .victim_found           (victim_found),
      .victim_entry           (victim_entry),
      .no_victim              (no_victim),
      .fill_alloc_ready       (fill_alloc_ready),
      .commit_fire            (commit_fire || release_valid),
      .lookup_busy            (lookup_busy),
      .lookup_done            (lookup_done),
      .lookup_flow            (lookup_flow),
      .pin_fire               (pin_fire),
      .alloc_fire             (alloc_fire),
      .alloc_entry            (alloc_entry),
      .mark_fire              (mark_fire),
      .mark_dec               (mark_dec),
      .hit_entry              (hit_entry),
      .age_tick               (age_tick),
      .hit_pulse              (hit_pulse),
      .miss_pulse             (miss_pulse),
      .stream_in_ready        (stream_in_ready),
      .stream_push            (stream_push),
      .stream_entry           (stream_in.entry),
      .stream_none            (stream_in.none),
      .stream_tag             (stream_in.tag),
      .stream_flow_start      (stream_in.flow_start),
      .pin_entry              (pin_entry),
      .pin_none               (pin_none)
  );

  // Fill from memory
  ppk_ctx_fill #(
      .ENTRIES(ENTRIES),
      .BANKS  (BANKS)
  ) u_fill (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctx_base              (ctx_base_q),
      .alloc_valid           (alloc_fire),
      .alloc_ready           (fill_alloc_ready),
      .alloc_entry           (alloc_entry),
      .alloc_flow            (lookup_flow),
      .alloc_head_only       (stream_in.flow_start),
      .save_mute_valid       (save_mute),
      .save_mute_entry       (save_req_entry),
      .save_mute_write       (save_mute_write),
      .fill_axi_rd_req_valid (ctx_axi_rd_req_valid),
      .axi_fill_rd_req_ready (axi_ctx_rd_req_ready),
      .fill_axi_rd_req       (ctx_axi_rd_req),
      .axi_fill_rd_resp_valid(axi_ctx_rd_resp_valid),
      .fill_axi_rd_resp_ready(ctx_axi_rd_resp_ready),
      .axi_fill_rd_resp      (axi_ctx_rd_resp),
      .fill_bank_valid       (port_valid[FILL_PORT]),
      .fill_bank_index       (port_bank[FILL_PORT]),
      .fill_bank_addr        (port_addr[FILL_PORT]),
      .fill_bank_data        (port_data[FILL_PORT]),
      .slot_busy             (fill_slot_busy),
      .slot_entry            (fill_slot_entry),
      .slot_landed           (fill_slot_landed),
      .slot_error            (fill_slot_error),
      .slot_fail_low         (fill_slot_fail_low),
      .slot_muted            (fill_slot_muted),
      .fill_head_valid       (fill_head_valid),
      .fill_head_entry       (fill_head_entry),
      .fill_head_error       (fill_head_error),
      .fill_head_header      (fill_head_header),
      .fill_done_valid       (fill_done_valid),
      .fill_done_entry       (fill_done_entry),
      .fill_done_error       (fill_done_error),
      .fill_done_fail_low    (fill_done_fail_low),
      .fill_read_error       (fill_read_error),
      .fill_done_addr        (fill_done_addr),
      .fill_idle             (fill_idle)
  );

  assign port_write[FILL_PORT] = 1'b1;

  // Choose what to write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_count_q <= '0;
      pressure_q <= 1'b0;
    end else begin
      dirty_count_q <= (ENTRY_W + 1)'($countones(entry_dirty | entry_wb_busy));
      pressure_q <= (dirty_count_q > (ENTRY_W + 1)'(DIRTY_LIMIT));
    end
  end

  always_comb begin
    wb_start_valid = 1'b0;
    wb_start_entry = '0;
    if (cmd_wb_valid || flush_wb_valid) begin
      wb_start_valid = 1'b1;
      wb_start_entry = cmd_wb_entry;
    end else if (pressure_q && wb_pick_found) begin
      wb_start_valid = 1'b1;
      wb_start_entry = wb_pick_entry;
    end
  end

  assign wb_start_fire = wb_start_valid && wb_start_ready;

  ppk_ctx_wb #(
      .ENTRIES(ENTRIES),
      .BANKS  (BANKS)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base_q),
      .start_valid(wb_start_valid),
      .start_ready(wb_start_ready),
      .start_entry(wb_start_entry),
      .start_flow(entry_flow[wb_start_entry]),
      .start_beats         (entry_hdr_valid[wb_start_entry] ?
                          COUNT_W'(CTX_ENTRY_BEAT) + COUNT_W'(entry_beats[wb_start_entry]) :
                          COUNT_W'(1)),
      .start_clear_valid(!entry_hdr_valid[wb_start_entry]),
      .wb_bank_valid(port_valid[WB_PORT]),
      .wb_bank_index(port_bank[WB_PORT]),
      .wb_bank_addr(port_addr[WB_PORT]),
      .bank_wb_grant(port_grant[WB_PORT]),
      .bank_read_data(bank_read_data),
      .wb_axi_wr_req_valid(ctx_axi_wr_req_valid),
      .axi_wb_wr_req_ready(axi_ctx_wr_req_ready),
      .wb_axi_wr_req(ctx_axi_wr_req),
      .wb_axi_wr_data_valid(ctx_axi_wr_data_valid),
      .axi_wb_wr_data_ready(axi_ctx_wr_data_ready),
      .wb_axi_wr_data(ctx_axi_wr_data),
      .axi_wb_wr_resp_valid(axi_ctx_wr_resp_valid),
      .wb_axi_wr_resp_ready(ctx_axi_wr_resp_ready),
      .axi_wb_wr_resp(axi_ctx_wr_resp),
      .read_done_valid(wb_read_done_valid),
      .read_done_entry(wb_read_done_entry),
      .wb_done_valid(wb_done_valid),
      .wb_done_entry(wb_done_entry),
      .wb_done_error(wb_done_error),
      .wb_done_addr(wb_done_addr),
      .wb_idle(wb_idle)
  );

  assign port_write[WB_PORT] = 1'b0;
  assign port_data[WB_PORT]  = '0;

  // Data banks
  ppk_ctx_banks #(
      .PORTS(PORTS),
      .BANKS(BANKS),
      .DEPTH(BANK_DEPTH)
  ) u_banks (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_valid    (port_valid),
      .port_write    (port_write),
      .port_bank     (port_bank),
      .port_addr     (port_addr),
      .port_data     (port_data),
      .port_grant    (port_grant),
      .bank_read_data(bank_read_data)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ppk_ctx_stream_t stream_entry;
    logic [$clog2(STREAM_DEPTH+1)-1:0] stream_count;
    logic load_start_ready;
    logic start_error;
    logic start_alone;

    ppk_fifo #(
        .WIDTH($bits(ppk_ctx_stream_t)),
        .DEPTH(STREAM_DEPTH)
    ) u_stream_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (stream_push[lane]),
        .in_ready (stream_in_ready[lane]),
        .in_data  (stream_in),
        .out_valid(stream_valid[lane]),
        .out_ready(stream_pop[lane]),
        .out_data (stream_entry),
        .count    (stream_count)
    );

    // Start the stream once the header has landed, or at once for a FLOW_START job
    assign stream_head[lane] = stream_entry;
    assign stream_pop[lane] = stream_valid[lane] && load_start_ready &&
                              (stream_entry.none || stream_entry.flow_start ||
                               !entry_filling[stream_entry.entry] ||
                               entry_head_landed[stream_entry.entry]);
    assign start_error = stream_entry.none;
    assign start_alone = stream_entry.flow_start || !entry_live[stream_entry.entry];

    ppk_ctx_load #(
        .ENTRIES(ENTRIES),
        .BANKS  (BANKS)
    ) u_load (
        .clk(clk),
        .rst_n(rst_n),
        .start_valid(stream_pop[lane]),
        .start_ready(load_start_ready),
        .start_entry(stream_entry.entry),
        .start_tag(stream_entry.tag),
        .start_beats        ((start_error || start_alone) ? COUNT_W'(1) :
                           COUNT_W'(CTX_ENTRY_BEAT) +
                           COUNT_W'(entry_beats[stream_entry.entry])),
        .start_clear_valid(start_alone),
        .start_error(start_error),
        .start_empty(stream_entry.flow_start && !stream_entry.none),
        .entry_filling(entry_filling),
        .entry_fill_error(entry_fill_error),
        .entry_fail_low(entry_fail_low),
        .slot_busy(fill_slot_busy),
        .slot_entry(fill_slot_entry),
        .slot_landed(fill_slot_landed),
        .slot_error(fill_slot_error),
        .slot_fail_low(fill_slot_fail_low),
        .slot_muted(fill_slot_muted),
        .load_bank_valid(port_valid[LOAD_PORT+lane]),
        .load_bank_index(port_bank[LOAD_PORT+lane]),
        .load_bank_addr(port_addr[LOAD_PORT+lane]),
        .bank_load_grant(port_grant[LOAD_PORT+lane]),
        .bank_read_data(bank_read_data),
        .ctx_lane_load_valid(ctx_lane_load_valid[lane]),
        .lane_ctx_load_ready(lane_ctx_load_ready[lane]),
        .ctx_lane_load(ctx_lane_load[lane]),
        .load_idle(load_idle[lane])
    );

    assign port_write[LOAD_PORT+lane] = 1'b0;
    assign port_data[LOAD_PORT+lane]  = '0;

    // Find the entry that the save's job pinned
    assign save_req_entry[lane] = pin_entry[lane_ctx_save_req[lane].tag];
    assign save_req_none[lane]  = pin_none[lane_ctx_save_req[lane].tag];

    ppk_ctx_save #(
        .ENTRIES(ENTRIES),
        .BANKS  (BANKS)
    ) u_save (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .lane_ctx_save_req_valid(lane_ctx_save_req_valid[lane]),
        .ctx_lane_save_req_ready(ctx_lane_save_req_ready[lane]),
        .lane_ctx_save_req      (lane_ctx_save_req[lane]),
        .lane_ctx_save_valid    (lane_ctx_save_valid[lane]),
        .ctx_lane_save_ready    (ctx_lane_save_ready[lane]),
        .lane_ctx_save          (lane_ctx_save[lane]),
        .req_entry              (save_req_entry[lane]),
        .req_none               (save_req_none[lane]),
        .save_accept            (save_accept[lane]),
        .save_entry             (save_entry[lane]),
        .save_none              (save_none[lane]),
        .save_mute              (save_mute[lane]),
        .save_mute_write        (save_mute_write[lane]),
        .entry_blocked          (entry_wb_reading[save_entry[lane]]),
        .entry_filling          (entry_filling[save_entry[lane]]),
        .save_bank_valid        (port_valid[SAVE_PORT+lane]),
        .save_bank_index        (port_bank[SAVE_PORT+lane]),
        .save_bank_addr         (port_addr[SAVE_PORT+lane]),
        .save_bank_data         (port_data[SAVE_PORT+lane]),
        .bank_save_grant        (port_grant[SAVE_PORT+lane]),
        .commit_valid           (commit_valid[lane]),
        .commit_ready           (commit_grant[lane]),
        .commit_kind            (commit_kind[lane]),
        .commit_header          (commit_header[lane]),
        .save_idle              (save_idle[lane])
    );

    assign port_write[SAVE_PORT+lane] = 1'b1;

    /* verilator lint_off UNUSEDSIGNAL */
    // Queue level is covered by its ready
    logic unused_stream;
    assign unused_stream = ^stream_count;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Commit saves and count slot references
  ppk_ctx_commit #(
      .ENTRIES(ENTRIES)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_all_cfg       (csr_all_cfg),
      .commit_valid      (commit_valid),
      .commit_grant      (commit_grant),
      .commit_kind       (commit_kind),
      .commit_header     (commit_header),
      .save_entry        (save_entry),
      .save_none         (save_none),
      .entry_live        (entry_live),
      .entry_slot        (entry_slot),
      .mark_fire         (mark_fire),
      .mark_dec          (mark_dec),
      .hit_entry         (hit_entry),
      .commit_fire       (commit_fire),
      .commit_apply      (commit_apply),
      .commit_entry      (commit_entry),
      .commit_kind_sel   (commit_kind_sel),
      .commit_header_sel (commit_header_sel),
      .release_valid     (release_valid),
      .release_slot      (release_slot),
      .ctx_rsm_ref_inc   (ctx_rsm_ref_inc),
      .ctx_rsm_ref_dec   (ctx_rsm_ref_dec),
      .ctx_lane_save_done(ctx_lane_save_done)
  );

  // Run context commands
  ppk_ctx_cmd #(
      .ENTRIES(ENTRIES)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_ctx_cmd       (csr_ctx_cmd),
      .ctx_csr_cmd_busy  (ctx_csr_cmd_busy),
      .entry_pinned      (entry_pinned),
      .entry_dirty       (entry_dirty),
      .entry_filling     (entry_filling),
      .entry_saving      (entry_saving),
      .entry_wb_busy     (entry_wb_busy),
      .entry_dirty_set   (entry_dirty_set),
      .lookup_busy       (lookup_busy),
      .lookup_done       (lookup_done),
      .lookup_mark       (mark_fire),
      .lookup_alloc      (alloc_fire),
      .lookup_hit_entry  (hit_entry),
      .lookup_alloc_entry(alloc_entry),
      .cmd_lookup_valid  (cmd_lookup_fire),
      .cmd_flow          (cmd_flow),
      .cmd_hold_flow     (cmd_hold_flow),
      .cmd_hold_all      (cmd_hold_all),
      .fill_done_valid   (fill_done_valid),
      .fill_done_entry   (fill_done_entry),
      .fill_done_error   (fill_done_error),
      .wb_start_fire     (wb_start_fire),
      .wb_start_entry    (wb_start_entry),
      .wb_done_valid     (wb_done_valid),
      .wb_done_entry     (wb_done_entry),
      .cmd_wb_valid      (cmd_wb_valid),
      .flush_wb_valid    (flush_wb_valid),
      .cmd_wb_entry      (cmd_wb_entry),
      .cmd_unpin         (cmd_unpin),
      .cmd_free          (cmd_free),
      .cmd_entry         (cmd_entry),
      .cmd_idle          (cmd_idle)
  );

  // Report errors and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q  <= 1'b0;
      write_error_q <= 1'b0;
      error_addr_q  <= '0;
      hit_q_pulse   <= 1'b0;
      miss_q_pulse  <= 1'b0;
      known_valid_q <= '0;
      known_tag_q   <= '0;
    end else begin
      read_error_q  <= fill_read_error;
      write_error_q <= wb_done_valid && wb_done_error;
      if (fill_read_error) begin
        error_addr_q <= fill_done_addr;
      end else if (wb_done_valid && wb_done_error) begin
        error_addr_q <= wb_done_addr;
      end
      hit_q_pulse  <= hit_pulse;
      miss_q_pulse <= miss_pulse;
      known_valid_q <= stream_push & {LANES{!alloc_fire || stream_in.flow_start}};
      known_tag_q <= stream_in.tag;
    end
  end

  // Tell the lane which jobs will not wait for a fill: hits, FLOW_START jobs and jobs
  // without an entry
  assign ctx_lane_known_valid = known_valid_q;
  assign ctx_lane_known_tag = known_tag_q;

  assign ctx_csr_read_error = read_error_q;
  assign ctx_csr_write_error = write_error_q;
  assign ctx_csr_error_addr = error_addr_q;
  assign ctx_csr_hit = hit_q_pulse;
  assign ctx_csr_miss = miss_q_pulse;

  assign ctx_csr_idle = !lookup_busy && cmd_idle && fill_idle && wb_idle &&
                        (entry_pinned == '0) && (stream_valid == '0) && (load_idle == '1) &&
                        (save_idle == '1);

  /* verilator lint_off UNUSEDSIGNAL */
  // Stream heads are left unread
  logic unused_stream_head;
  assign unused_stream_head = ^stream_head;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
