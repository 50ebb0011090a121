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

  typedef enum logic [1:0] {
    LOOKUP_LOAD = 2'd0,
    LOOKUP_INVALIDATE = 2'd1
  } ppk_ctx_lookup_e;

  typedef struct packed {
    entry_index_t     entry;
    logic             none;
    logic [TAG_W-1:0] tag;
    logic             flow_start;
  } ppk_ctx_stream_t;

  // Entry state, tags in flops
  logic            [   ENTRIES-1:0]                    present_q;
  logic            [   ENTRIES-1:0][       FLOW_W-1:0] flow_q;
  logic            [   ENTRIES-1:0]                    pinned_q;
  logic            [   ENTRIES-1:0]                    dirty_q;
  logic            [   ENTRIES-1:0]                    filling_q;
  logic            [   ENTRIES-1:0]                    fill_error_q;
  logic            [   ENTRIES-1:0]                    wb_busy_q;
  logic            [   ENTRIES-1:0]                    wb_reading_q;
  logic            [   ENTRIES-1:0]                    saving_q;
  logic            [   ENTRIES-1:0]                    hdr_valid_q;
  logic            [   ENTRIES-1:0]                    hdr_gen_ok_q;
  logic            [   ENTRIES-1:0][       SLOT_W-1:0] hdr_slot_q;
  logic            [   ENTRIES-1:0][ENTRY_BEATS_W-1:0] entry_beats_q;
  logic            [   ENTRIES-1:0][        AGE_W-1:0] age_q;
  logic            [   ENTRIES-1:0]                    live;
  logic            [   ENTRIES-1:0]                    victim_ok;
  logic            [   ENTRIES-1:0]                    wb_ok;
  entry_index_t    [  JOB_TAGS-1:0]                    pin_entry_q;
  logic            [  JOB_TAGS-1:0]                    pin_none_q;
  logic            [   ENTRIES-1:0]                    wb_failed_q;
  logic                                                no_victim;
  logic                                                refuse_fire;

  // Lookup
  logic                                                lookup_valid_q;
  ppk_ctx_lookup_e                                     lookup_kind_q;
  logic            [     TAG_W-1:0]                    lookup_tag_q;
  logic            [    LANE_W-1:0]                    lookup_lane_q;
  logic            [    FLOW_W-1:0]                    lookup_flow_q;
  logic                                                lookup_flow_start_q;
  logic            [   ENTRIES-1:0]                    hit_q;
  logic                                                hit_fresh_q;
  logic                                                hit_any;
  entry_index_t                                        hit_entry;
  logic                                                dispatch_fire;
  logic                                                cmd_lookup_fire;
  logic                                                lookup_start;
  logic                                                lookup_done;
  logic                                                tag_change;
  logic                                                decide;
  logic                                                stream_ready;

  logic                                                victim_valid;
  entry_index_t                                        victim_entry;
  logic                                                victim_usable;
  logic                                                wb_pick_valid;
  entry_index_t                                        wb_pick_entry;
  logic            [   ENTRIES-1:0][          AGE_W:0] victim_key;
  logic            [   ENTRIES-1:0][          AGE_W:0] wb_key;

  // Events on entries
  logic                                                pin_fire;
  logic                                                alloc_fire;
  entry_index_t                                        alloc_entry;
  logic                                                alloc_by_cmd;
  logic                                                mark_fire;
  logic                                                age_tick;
  logic                                                hit_pulse;
  logic                                                miss_pulse;

  // Fill engine
  logic                                                fill_alloc_ready;
  logic                                                fill_done_valid;
  entry_index_t                                        fill_done_entry;
  logic                                                fill_done_error;
  ppk_ctx_hdr_t                                        fill_done_header;
  logic            [AXI_ADDR_W-1:0]                    fill_done_addr;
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
  logic                                                commit_apply;
  logic            [     LANES-1:0]                    save_idle;
  logic            [     LANES-1:0]                    commit_valid;
  logic            [     LANES-1:0]                    commit_grant;
  ppk_save_kind_e  [     LANES-1:0]                    commit_kind;
  ppk_ctx_hdr_t    [     LANES-1:0]                    commit_header;
  logic                                                commit_fire;
  entry_index_t                                        commit_entry;
  ppk_save_kind_e                                      commit_kind_sel;
  ppk_ctx_hdr_t                                        commit_header_sel;
  logic                                                commit_new_live;
  logic                                                commit_old_live;
  logic                                                commit_inc;
  logic                                                commit_dec;
  logic                                                mark_dec;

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
  logic            [   ENTRIES-1:0]                    dirty_set_mask;

  // Registered outputs
  ppk_slot_ref_t                                       ref_inc_q;
  ppk_slot_ref_t                                       ref_dec_q;
  logic            [     LANES-1:0]                    save_done_q;
  logic                                                read_error_q;
  logic                                                write_error_q;
  logic            [AXI_ADDR_W-1:0]                    error_addr_q;
  logic                                                hit_q_pulse;
  logic            [AXI_ADDR_W-1:0]                    ctx_base_q;
  logic                                                miss_q_pulse;

  // Keep the context base in a flop, away from the address adders
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_base_q <= '0;
    end else begin
      ctx_base_q <= csr_all_cfg.ctx_base;
    end
  end

  // Derive per-entry eligibility
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      live[entry] = hdr_valid_q[entry] && hdr_gen_ok_q[entry] && !fill_error_q[entry];
      victim_ok[entry] = !pinned_q[entry] && !dirty_q[entry] && !wb_busy_q[entry] &&
                         !filling_q[entry] && !saving_q[entry];
      wb_ok[entry] = present_q[entry] && dirty_q[entry] && !pinned_q[entry] &&
                     !wb_busy_q[entry] && !saving_q[entry] && !filling_q[entry];
      victim_key[entry] = {!present_q[entry], age_q[entry]};
      wb_key[entry] = {!wb_failed_q[entry], age_q[entry]};
    end
  end

  // Find no entry that can ever be a victim
  assign no_victim = &(pinned_q | (wb_failed_q & (dirty_q | wb_busy_q)));

  // Pick the victim and the write-back candidate in the background. The write-back
  // prefers entries that have not failed yet, so that every dirty entry gets tried.
  ppk_ctx_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  (AGE_W + 1)
  ) u_victim_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidate (victim_ok),
      .key       (victim_key),
      .best_valid(victim_valid),
      .best_index(victim_entry)
  );

  ppk_ctx_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  (AGE_W + 1)
  ) u_wb_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidate (wb_ok),
      .key       (wb_key),
      .best_valid(wb_pick_valid),
      .best_index(wb_pick_entry)
  );

  // Accept a load when the lookup stage is free
  assign ctx_dispatch_load_ready = !lookup_valid_q && !cmd_hold_all &&
                                   !(cmd_hold_flow && (dispatch_all_job.flow_id == cmd_flow));
  assign dispatch_fire = dispatch_ctx_load_valid && ctx_dispatch_load_ready;
  assign lookup_start = dispatch_fire || cmd_lookup_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_start) begin
      lookup_valid_q <= 1'b1;
    end else if (lookup_done) begin
      lookup_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_lookup_fire) begin
      lookup_kind_q <= LOOKUP_INVALIDATE;
      lookup_flow_q <= cmd_flow;
      lookup_flow_start_q <= 1'b0;
    end else if (dispatch_fire) begin
      lookup_kind_q <= LOOKUP_LOAD;
      lookup_tag_q <= dispatch_all_job.tag;
      lookup_lane_q <= dispatch_all_job.lane;
      lookup_flow_q <= dispatch_all_job.flow_id;
      lookup_flow_start_q <= dispatch_all_job.flow_start;
    end
  end

  // Match the flow against every tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= '0;
      hit_fresh_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        hit_q[entry] <= present_q[entry] && (flow_q[entry] == lookup_flow_q);
      end
      hit_fresh_q <= lookup_valid_q && !lookup_start && !lookup_done && !tag_change;
    end
  end

  always_comb begin
    hit_any   = (hit_q != '0);
    hit_entry = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (hit_q[entry]) begin
        hit_entry = hit_entry | entry_index_t'(entry);
      end
    end
  end

  // Decide the lookup
  assign decide = lookup_valid_q && hit_fresh_q;
  assign victim_usable = victim_valid && victim_ok[victim_entry] && fill_alloc_ready;

  always_comb begin
    stream_ready = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lookup_lane_q == LANE_W'(lane)) begin
        stream_ready = stream_in_ready[lane];
      end
    end
  end

  always_comb begin
    pin_fire = 1'b0;
    alloc_fire = 1'b0;
    alloc_entry = victim_entry;
    alloc_by_cmd = 1'b0;
    mark_fire = 1'b0;
    mark_dec = 1'b0;
    refuse_fire = 1'b0;
    lookup_done = 1'b0;
    age_tick = 1'b0;
    hit_pulse = 1'b0;
    miss_pulse = 1'b0;
    if (decide) begin
      if (lookup_kind_q == LOOKUP_LOAD) begin
        if (hit_any) begin
          if (!pinned_q[hit_entry] && stream_ready) begin
            pin_fire = 1'b1;
            lookup_done = 1'b1;
            age_tick = 1'b1;
            hit_pulse = 1'b1;
          end
        end else if (victim_usable && stream_ready) begin
          alloc_fire = 1'b1;
          lookup_done = 1'b1;
          age_tick = 1'b1;
          miss_pulse = 1'b1;
        end else if (no_victim && stream_ready) begin
          refuse_fire = 1'b1;
          lookup_done = 1'b1;
          miss_pulse  = 1'b1;
        end
      end else begin
        if (hit_any) begin
          if (pinned_q[hit_entry] || saving_q[hit_entry] || filling_q[hit_entry]) begin
            lookup_done = 1'b1;
          end else if (!commit_fire) begin
            mark_fire = 1'b1;
            mark_dec = live[hit_entry];
            lookup_done = 1'b1;
          end
        end else if (victim_usable) begin
          alloc_fire   = 1'b1;
          alloc_by_cmd = 1'b1;
          lookup_done  = 1'b1;
        end
      end
    end
  end

  assign tag_change = alloc_fire || cmd_free;

  // Queue each lane's load streams in dispatch order
  assign stream_in.entry = hit_any ? hit_entry : victim_entry;
  assign stream_in.none = refuse_fire;
  assign stream_in.tag = lookup_tag_q;
  assign stream_in.flow_start = lookup_flow_start_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stream_push[lane] = (pin_fire || (alloc_fire && !alloc_by_cmd) || refuse_fire) &&
                          (lookup_lane_q == LANE_W'(lane));
    end
  end

  always_ff @(posedge clk) begin
    if (pin_fire || (alloc_fire && !alloc_by_cmd) || refuse_fire) begin
      pin_entry_q[lookup_tag_q] <= stream_in.entry;
      pin_none_q[lookup_tag_q]  <= refuse_fire;
    end
  end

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
      .alloc_flow            (lookup_flow_q),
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
      .fill_done_valid       (fill_done_valid),
      .fill_done_entry       (fill_done_entry),
      .fill_done_error       (fill_done_error),
      .fill_done_header      (fill_done_header),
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
      dirty_count_q <= (ENTRY_W + 1)'($countones(dirty_q | wb_busy_q));
      pressure_q <= (dirty_count_q > (ENTRY_W + 1)'(DIRTY_LIMIT));
    end
  end

  always_comb begin
    wb_start_valid = 1'b0;
    wb_start_entry = '0;
    if (cmd_wb_valid || flush_wb_valid) begin
      wb_start_valid = 1'b1;
      wb_start_entry = cmd_wb_entry;
    end else if (pressure_q && wb_pick_valid && wb_ok[wb_pick_entry]) begin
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
      .start_flow(flow_q[wb_start_entry]),
      .start_beats         (hdr_valid_q[wb_start_entry] ?
                          COUNT_W'(CTX_ENTRY_BEAT) + COUNT_W'(entry_beats_q[wb_start_entry]) :
                          COUNT_W'(1)),
      .start_clear_valid(!hdr_valid_q[wb_start_entry]),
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

    // Start the stream once the fill has landed
    assign stream_head[lane] = stream_entry;
    assign stream_pop[lane] = stream_valid[lane] && load_start_ready &&
                              (stream_entry.none || !filling_q[stream_entry.entry]);
    assign start_error = stream_entry.none || fill_error_q[stream_entry.entry];
    assign start_alone = stream_entry.flow_start || !live[stream_entry.entry];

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
                           COUNT_W'(entry_beats_q[stream_entry.entry])),
        .start_clear_valid(start_alone),
        .start_error(start_error),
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
        .req_entry              (pin_entry_q[lane_ctx_save_req[lane].tag]),
        .req_none               (pin_none_q[lane_ctx_save_req[lane].tag]),
        .save_accept            (save_accept[lane]),
        .save_entry             (save_entry[lane]),
        .save_none              (save_none[lane]),
        .entry_blocked          (wb_reading_q[save_entry[lane]]),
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

  // Commit one save per cycle, since the slot reference ports are single
  ppk_rr_arb #(
      .N(LANES)
  ) u_commit_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(commit_valid),
      .advance(1'b1),
      .grant  (commit_grant)
  );

  assign commit_fire = (commit_valid != '0);

  always_comb begin
    commit_entry = '0;
    commit_apply = 1'b0;
    commit_kind_sel = SAVE_DISCARD;
    commit_header_sel = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (commit_grant[lane]) begin
        commit_entry = save_entry[lane];
        commit_apply = !save_none[lane];
        commit_kind_sel = ppk_save_kind_e'(commit_kind[lane]);
        commit_header_sel = commit_header[lane];
      end
    end
  end

  // Compare the old and new slot references
  assign commit_old_live = live[commit_entry];
  assign commit_new_live = commit_header_sel.valid &&
                           (commit_header_sel.generation == csr_all_cfg.generation);

  always_comb begin
    commit_inc = 1'b0;
    commit_dec = 1'b0;
    if (commit_apply) begin
      case (commit_kind_sel)
        SAVE_WRITE: begin
          commit_inc = commit_new_live && (!commit_old_live ||
                                           (hdr_slot_q[commit_entry] != commit_header_sel.slot));
          commit_dec = commit_old_live && (!commit_new_live ||
                                           (hdr_slot_q[commit_entry] != commit_header_sel.slot));
        end
        SAVE_DROP: begin
          commit_dec = commit_old_live;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_inc_q   <= '0;
      ref_dec_q   <= '0;
      save_done_q <= '0;
    end else begin
      ref_inc_q.valid <= commit_inc;
      ref_inc_q.slot <= commit_header_sel.slot;
      ref_dec_q.valid <= commit_dec || mark_dec;
      ref_dec_q.slot <= mark_fire ? hdr_slot_q[hit_entry] : hdr_slot_q[commit_entry];
      save_done_q <= commit_grant & {LANES{commit_fire}};
    end
  end

  assign ctx_rsm_ref_inc = ref_inc_q;
  assign ctx_rsm_ref_dec = ref_dec_q;
  assign ctx_lane_save_done = save_done_q;

  // Run context commands
  ppk_ctx_cmd #(
      .ENTRIES(ENTRIES)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_ctx_cmd       (csr_ctx_cmd),
      .ctx_csr_cmd_busy  (ctx_csr_cmd_busy),
      .entry_pinned      (pinned_q),
      .entry_dirty       (dirty_q),
      .entry_filling     (filling_q),
      .entry_saving      (saving_q),
      .entry_wb_busy     (wb_busy_q),
      .entry_dirty_set   (dirty_set_mask),
      .lookup_busy       (lookup_valid_q),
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

  // Mark this cycle's dirty events per entry
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      dirty_set_mask[entry] = (wb_done_valid && (wb_done_entry == entry_index_t'(entry)) &&
                               wb_done_error) ||
                              (mark_fire && (hit_entry == entry_index_t'(entry))) ||
                              (commit_apply && (commit_entry == entry_index_t'(entry)) &&
                               ((commit_kind_sel == SAVE_WRITE) ||
                                (commit_kind_sel == SAVE_DROP)));
    end
  end

  // Update entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
      pinned_q <= '0;
      dirty_q <= '0;
      filling_q <= '0;
      fill_error_q <= '0;
      wb_busy_q <= '0;
      wb_reading_q <= '0;
      saving_q <= '0;
      hdr_valid_q <= '0;
      hdr_gen_ok_q <= '0;
      hdr_slot_q <= '0;
      entry_beats_q <= '0;
      age_q <= '0;
      flow_q <= '0;
      wb_failed_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // Age every entry on each load, restart on use
        if (age_tick && (age_q[entry] != '1)) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end

        // New context
        if (alloc_fire && (alloc_entry == entry_index_t'(entry))) begin
          present_q[entry] <= 1'b1;
          flow_q[entry] <= lookup_flow_q;
          pinned_q[entry] <= 1'b1;
          filling_q[entry] <= 1'b1;
          fill_error_q[entry] <= 1'b0;
          dirty_q[entry] <= 1'b0;
          hdr_valid_q[entry] <= 1'b0;
          hdr_gen_ok_q[entry] <= 1'b0;
          age_q[entry] <= '0;
          wb_failed_q[entry] <= 1'b0;
        end

        // Hit pins the entry
        if (pin_fire && (hit_entry == entry_index_t'(entry))) begin
          pinned_q[entry] <= 1'b1;
          age_q[entry] <= '0;
        end

        // Invalidate in place
        if (mark_fire && (hit_entry == entry_index_t'(entry))) begin
          hdr_valid_q[entry] <= 1'b0;
          dirty_q[entry] <= 1'b1;
        end

        // Fill landed
        if (fill_done_valid && (fill_done_entry == entry_index_t'(entry))) begin
          filling_q[entry] <= 1'b0;
          fill_error_q[entry] <= fill_done_error;
          hdr_valid_q[entry] <= !fill_done_error && fill_done_header.valid;
          hdr_gen_ok_q[entry] <= (fill_done_header.generation == csr_all_cfg.generation);
          hdr_slot_q[entry] <= fill_done_header.slot;
          entry_beats_q[entry] <= clamp_entries(fill_done_header.entry_count);
        end

        // Command releases
        if (cmd_unpin && (cmd_entry == entry_index_t'(entry))) begin
          pinned_q[entry] <= 1'b0;
        end
        if (cmd_free && (cmd_entry == entry_index_t'(entry))) begin
          present_q[entry] <= 1'b0;
          pinned_q[entry] <= 1'b0;
          fill_error_q[entry] <= 1'b0;
        end

        // Save in progress
        for (int lane = 0; lane < LANES; lane++) begin
          if (save_accept[lane] && !pin_none_q[lane_ctx_save_req[lane].tag] &&
              (pin_entry_q[lane_ctx_save_req[lane].tag] == entry_index_t'(entry))) begin
            saving_q[entry] <= 1'b1;
          end
        end

        // Save committed
        if (commit_apply && (commit_entry == entry_index_t'(entry))) begin
          saving_q[entry] <= 1'b0;
          pinned_q[entry] <= 1'b0;
          age_q[entry] <= '0;
          case (commit_kind_sel)
            SAVE_WRITE: begin
              hdr_valid_q[entry] <= commit_header_sel.valid;
              hdr_gen_ok_q[entry] <= (commit_header_sel.generation == csr_all_cfg.generation);
              hdr_slot_q[entry] <= commit_header_sel.slot;
              entry_beats_q[entry] <= clamp_entries(commit_header_sel.entry_count);
              fill_error_q[entry] <= 1'b0;
              dirty_q[entry] <= 1'b1;
            end
            SAVE_DROP: begin
              hdr_valid_q[entry] <= 1'b0;
              dirty_q[entry] <= 1'b1;
            end
            default: begin
              if (fill_error_q[entry]) begin
                present_q[entry] <= 1'b0;
                fill_error_q[entry] <= 1'b0;
              end
            end
          endcase
        end

        // Write-back progress, an error leaves the entry dirty
        if (wb_start_fire && (wb_start_entry == entry_index_t'(entry))) begin
          wb_busy_q[entry] <= 1'b1;
          wb_reading_q[entry] <= 1'b1;
          dirty_q[entry] <= 1'b0;
        end
        if (wb_read_done_valid && (wb_read_done_entry == entry_index_t'(entry))) begin
          wb_reading_q[entry] <= 1'b0;
        end

        // Remember a failed write-back
        if (wb_done_valid && (wb_done_entry == entry_index_t'(entry))) begin
          wb_busy_q[entry]   <= 1'b0;
          wb_failed_q[entry] <= wb_done_error;
          if (wb_done_error) begin
            dirty_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  function automatic logic [ENTRY_BEATS_W-1:0] clamp_entries(input logic [7:0] count);
    if (count > 8'(CTX_MAX_ENTRIES)) begin
      return ENTRY_BEATS_W'(CTX_MAX_ENTRIES);
    end
    return ENTRY_BEATS_W'(count);
  endfunction

  // Report errors and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q  <= 1'b0;
      write_error_q <= 1'b0;
      error_addr_q  <= '0;
      hit_q_pulse   <= 1'b0;
      miss_q_pulse  <= 1'b0;
    end else begin
      read_error_q  <= fill_done_valid && fill_done_error;
      write_error_q <= wb_done_valid && wb_done_error;
      if (fill_done_valid && fill_done_error) begin
        error_addr_q <= fill_done_addr;
      end else if (wb_done_valid && wb_done_error) begin
        error_addr_q <= wb_done_addr;
      end
      hit_q_pulse  <= hit_pulse;
      miss_q_pulse <= miss_pulse;
    end
  end

  assign ctx_csr_read_error = read_error_q;
  assign ctx_csr_write_error = write_error_q;
  assign ctx_csr_error_addr = error_addr_q;
  assign ctx_csr_hit = hit_q_pulse;
  assign ctx_csr_miss = miss_q_pulse;

  assign ctx_csr_idle = !lookup_valid_q && cmd_idle && fill_idle && wb_idle &&
                        (pinned_q == '0) && (stream_valid == '0) && (load_idle == '1) &&
                        (save_idle == '1);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag, lane, flow and FLOW_START of a job are used here
  ppk_job_t unused_job;
  assign unused_job = dispatch_all_job;
  logic unused_cfg;
  assign unused_cfg = ^{csr_all_cfg, stream_head, fill_done_header, commit_header_sel};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
