// Payload DMA

module ppk_dma
  import ppk_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input ppk_cfg_t csr_all_cfg,

    // Dispatched jobs
    input  logic     dispatch_dma_job_valid,
    output logic     dma_dispatch_job_ready,
    input  ppk_job_t dispatch_all_job,

    // Manager port
    output logic         dma_axi_rd_req_valid,
    input  logic         axi_dma_rd_req_ready,
    output ppk_rd_req_t  dma_axi_rd_req,
    input  logic         axi_dma_rd_resp_valid,
    output logic         dma_axi_rd_resp_ready,
    input  ppk_rd_resp_t axi_dma_rd_resp,

    // Lanes
    output logic         [LANES-1:0] dma_lane_payload_valid,
    input  logic         [LANES-1:0] lane_dma_payload_ready,
    output ppk_payload_t [LANES-1:0] dma_lane_payload,
    input  logic         [LANES-1:0] lane_dma_beat_consumed,
    input  logic         [LANES-1:0] lane_dma_abort,
    input  logic         [LANES-1:0] lane_dma_pace_hold,

    // Read requests of every client, whose data shares the read data channel
    input logic [RD_CLIENTS-1:0]      client_rd_req_fire,
    input logic [RD_CLIENTS-1:0][7:0] client_rd_req_len,

    output logic                     dma_csr_idle
);

  localparam int unsigned SEQ_W = 3;
  localparam int unsigned SEG_W = $clog2(SEGMENTS);
  localparam int unsigned SEG_ADDR_W = 48;
  localparam int unsigned SEG_LEN_W = 16;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned BYTE_W = 5;
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned END_BLOCK_W = SEG_LEN_W + 1 - WINDOW_W;
  localparam int unsigned INFO_DEPTH = 16;
  localparam int unsigned INFO_PTR_W = $clog2(INFO_DEPTH);
  localparam int unsigned INFO_COUNT_W = $clog2(INFO_DEPTH + 1);
  localparam int unsigned OPEN_DEPTH = 4;
  localparam int unsigned MAX_OUTSTANDING = 32;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned RESERVE_W = 8;
  localparam int unsigned LIMIT_MIN = 8;
  localparam int unsigned LIMIT_MAX = INPUT_BUFFER_BEATS;
  localparam int unsigned PACE_BUCKETS = 22;
  localparam int unsigned PACE_BUCKET_CYCLES = 16;
  localparam int unsigned PACE_PHASE_W = $clog2(PACE_BUCKET_CYCLES);
  localparam int unsigned PACE_BUCKET_W = $clog2(PACE_BUCKET_CYCLES + 1);
  localparam int unsigned PACE_SUM_W = $clog2(PACE_BUCKETS * PACE_BUCKET_CYCLES + 1);
  localparam int unsigned PACE_SLACK_HALVES = 3;
  localparam int unsigned PACE_FLOOR_HALVES = 28;
  localparam int unsigned PACE_HALF_W = PACE_SUM_W + 1;
  localparam int unsigned PACE_AHEAD_W = $clog2((INPUT_BUFFER_BEATS + 8) * 32 + 1);
  localparam int unsigned PACE_AHEAD_SLACK = PACE_SLACK_HALVES * 16;
  localparam int unsigned PACE_BUS_W = $clog2(MAX_OUTSTANDING * 8 + 1);
  localparam int unsigned PACE_INFLIGHT_BEATS = 6;
  localparam int unsigned INFLIGHT_W = $clog2(MAX_OUTSTANDING * 8 + 1);

  // Job as queued per lane
  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    ppk_seg_t [SEGMENTS-1:0] seg;
  } ppk_dma_job_t;

  // Job whose last beat has not been sent
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
  } ppk_dma_open_t;

  // One issued read as the return side needs it
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [BYTE_W-1:0] first;
    logic [BYTE_W-1:0] last_byte;
    logic [BEAT_W-1:0] beats_m1;
    logic              job_last;
  } ppk_dma_read_t;

  typedef struct packed {
    logic [SEG_ADDR_W-1:0] addr;
    ppk_dma_read_t         read;
  } ppk_dma_cand_t;

  // Lane side state
  logic          [        LANES-1:0]                lane_accept_ready;
  logic          [        LANES-1:0]                job_push;
  logic          [        LANES-1:0]                cand_killed;
  ppk_dma_cand_t [        LANES-1:0]                cand;
  logic          [        LANES-1:0]                info_in_ready;
  logic          [        LANES-1:0]                info_empty;
  logic          [        LANES-1:0][RESERVE_W-1:0] reserve;
  logic          [        LANES-1:0]                lane_eligible;
  logic          [        LANES-1:0]                lane_grant;
  logic          [        LANES-1:0]                lane_take;
  logic          [        LANES-1:0]                lane_resp_accept;
  logic          [        LANES-1:0]                lane_resp_here;
  logic          [        LANES-1:0]                lane_idle;
  logic          [        LANES-1:0]                walk_active;
  logic          [        LANES-1:0]                walk_end_here;
  logic          [        LANES-1:0]                walk_split;

  logic                                             req_free;
  logic                                             req_load;
  logic                                             req_valid_q;
  ppk_rd_req_t                                      req_q;
  ppk_rd_req_t                                      req_winner;
  logic          [OUTSTANDING_W-1:0]                outstanding_q;
  logic                                             resp_fire;
  logic                                             resp_last_fire;
  logic          [    RESERVE_W-1:0]                limit_q;
  logic          [      31-BYTE_W:0]                run_ahead_beats;
  logic          [ PACE_PHASE_W-1:0]                pace_phase_q;
  logic                                             pace_step;
  logic          [   PACE_BUS_W-1:0]                pace_bus_q;
  logic          [   PACE_BUS_W-1:0]                pace_bus_left;
  logic          [   PACE_BUS_W+1:0]                pace_bus_sum;
  logic          [   PACE_BUS_W+1:0]                pace_bus_bytes;
  logic          [   PACE_AHEAD_W:0]                pace_ahead_limit;
  logic                                             rd_req_fire;
  logic          [   PACE_BUS_W-1:0]                other_beats;
  logic          [   PACE_BUS_W-1:0]                other_beats_q;
  logic          [     PACE_BUS_W:0]                pace_bus_add;

  // Take jobs for the lane they name
  always_comb begin
    dma_dispatch_job_ready = 1'b0;
    job_push = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dispatch_all_job.lane == LANE_W'(lane)) begin
        dma_dispatch_job_ready = lane_accept_ready[lane];
        job_push[lane] = dispatch_dma_job_valid && lane_accept_ready[lane];
      end
    end
  end

  // Clamp the run-ahead limit to the input buffer
  assign run_ahead_beats = csr_all_cfg.run_ahead[31:BYTE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= RESERVE_W'(LIMIT_MIN);
    end else if (run_ahead_beats < (32 - BYTE_W)'(LIMIT_MIN)) begin
      limit_q <= RESERVE_W'(LIMIT_MIN);
    end else if (run_ahead_beats > (32 - BYTE_W)'(LIMIT_MAX)) begin
      limit_q <= RESERVE_W'(LIMIT_MAX);
    end else begin
      limit_q <= RESERVE_W'(run_ahead_beats);
    end
  end

  // Step the consumption window every bucket
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_phase_q <= '0;
    end else begin
      pace_phase_q <= pace_phase_q + 1'b1;
    end
  end

  assign pace_step = (pace_phase_q == '1);

  // Count the beats requested that the read data channel, at one beat a cycle, would not
  // have returned one latency after their request. A read requested now returns that many
  // cycles late at least. Context fills, descriptor fetches and ruleset loads share the
  // channel, so their beats are counted a cycle after their request.
  always_comb begin
    other_beats = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (client_rd_req_fire[client] && (client != RD_DMA)) begin
        other_beats = other_beats + PACE_BUS_W'(client_rd_req_len[client]) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_beats_q <= '0;
    end else begin
      other_beats_q <= other_beats;
    end
  end

  assign rd_req_fire = dma_axi_rd_req_valid && axi_dma_rd_req_ready;
  assign pace_bus_left = (pace_bus_q != '0) ? pace_bus_q - 1'b1 : '0;
  assign pace_bus_add = rd_req_fire ? (PACE_BUS_W + 1)'(req_q.len) + 1'b1 : '0;
  assign pace_bus_sum = (PACE_BUS_W + 2)'(pace_bus_left) + (PACE_BUS_W + 2)'(pace_bus_add) +
                        (PACE_BUS_W + 2)'(other_beats_q);
  assign pace_bus_bytes = {pace_bus_q, 2'b00};
  assign pace_ahead_limit = (PACE_AHEAD_W + 1)'(pace_bus_bytes) + (PACE_AHEAD_W + 1)'(PACE_AHEAD_SLACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_bus_q <= '0;
    end else begin
      pace_bus_q <= (pace_bus_sum[PACE_BUS_W+1:PACE_BUS_W] != '0) ? '1 :
                    pace_bus_sum[PACE_BUS_W-1:0];
    end
  end

  // Route returned beats by client tag
  always_comb begin
    dma_axi_rd_resp_ready = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_resp_here[lane] = (axi_dma_rd_resp.tag[LANE_W-1:0] == LANE_W'(lane));
      if (lane_resp_here[lane]) begin
        dma_axi_rd_resp_ready = lane_resp_accept[lane];
      end
    end
  end

  assign resp_fire = axi_dma_rd_resp_valid && dma_axi_rd_resp_ready;
  assign resp_last_fire = resp_fire && axi_dma_rd_resp.last;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                                                        job_in_ready;
    logic                                                        job_out_valid;
    logic                                                        job_pop;
    ppk_dma_job_t                                                job_in;
    ppk_dma_job_t                                                job_head;
    logic          [$clog2(LANE_QUEUE+1)-1:0]                    job_count;
    logic          [               SEQ_W-1:0]                    accept_seq_q;

    logic                                                        open_in_ready;
    logic                                                        open_valid;
    logic                                                        open_pop;
    ppk_dma_open_t                                               open_in;
    ppk_dma_open_t                                               open_head;
    logic          [$clog2(OPEN_DEPTH+1)-1:0]                    open_count;

    logic                                                        active_q;
    logic          [               SEG_W-1:0]                    seg_index_q;
    logic          [          SEG_ADDR_W-1:0]                    addr_q;
    logic          [ SEG_ADDR_W-WINDOW_W-1:0]                    addr_block_next_q;
    logic          [          SEG_ADDR_W-1:0]                    seg_addr;
    logic          [             SEG_LEN_W:0]                    seg_end;
    logic          [               SEG_W-1:0]                    load_index;
    logic          [               SEG_W-1:0]                    load_next_index;
    logic                                                        load_last;
    logic                                                        load_end_here;
    logic                                                        walk_load;
    logic                                                        walk_step;
    logic          [         END_BLOCK_W-1:0]                    end_blocks_q;
    logic          [            WINDOW_W-1:0]                    end_byte_q;
    logic                                                        end_here_q;
    logic                                                        last_seg_q;
    logic                                                        split_q;
    logic          [            WINDOW_W-1:0]                    offset;
    logic          [            WINDOW_W-1:0]                    last_offset;
    logic                                                        seg_done;
    logic          [               SEG_W-1:0]                    next_index;
    logic                                                        cand_valid_q;
    ppk_dma_cand_t                                               cand_q;
    logic                                                        cand_load;
    logic                                                        head_killed;

    logic                                                        kill_pending_q;
    logic          [               SEQ_W-1:0]                    kill_seq_q;
    logic                                                        kill_set;
    logic          [               SEQ_W-1:0]                    kill_set_seq;

    ppk_dma_read_t                                               info_q            [INFO_DEPTH];
    logic          [          INFO_DEPTH-1:0][        SEQ_W-1:0] info_seq_q;
    ppk_seg_t      [            SEGMENTS-1:0]                    head_seg;
    logic          [          INFO_DEPTH-1:0]                    info_drop_q;
    logic          [          INFO_PTR_W-1:0]                    info_read_ptr_q;
    logic          [          INFO_PTR_W-1:0]                    info_write_ptr_q;
    logic          [        INFO_COUNT_W-1:0]                    info_count_q;
    logic                                                        info_push;
    logic                                                        info_pop;
    logic                                                        info_push_drop;
    ppk_dma_read_t                                               info_head;
    logic                                                        head_dropped;

    logic          [              BEAT_W-1:0]                    beat_index_q;
    logic                                                        resp_here;
    logic                                                        resp_error;
    logic                                                        last_beat;
    logic          [              BYTE_W-1:0]                    beat_first;
    logic          [              BYTE_W-1:0]                    beat_end;
    logic                                                        data_load;
    logic                                                        inject_load;
    logic                                                        out_load;
    logic                                                        out_last_load;
    logic                                                        out_free;
    logic                                                        out_valid_q;
    ppk_payload_t                                                out_q;
    ppk_payload_t                                                out_next;
    logic                                                        inject_pending_q;
    logic                                                        abort_take;
    logic          [           RESERVE_W-1:0]                    reserve_q;
    logic          [          INFLIGHT_W-1:0]                    inflight_q;
    logic          [           RESERVE_W-1:0]                    reserve_add;
    logic          [           RESERVE_W-1:0]                    reserve_sub;
    logic          [       PACE_BUCKET_W-1:0]                    pace_bucket_q;
    logic          [       PACE_BUCKET_W-1:0]                    pace_bucket_in;
    logic          [        PACE_BUCKETS-1:0][PACE_BUCKET_W-1:0] pace_history_q;
    logic          [          PACE_SUM_W-1:0]                    pace_sum_q;
    logic          [         PACE_HALF_W-1:0]                    pace_rate;
    logic          [         PACE_HALF_W-1:0]                    pace_need;
    logic                                                        pace_ok;
    logic          [        PACE_AHEAD_W-1:0]                    pace_ahead_q;
    logic          [        PACE_AHEAD_W-1:0]                    pace_ahead_left;
    logic          [        PACE_AHEAD_W-1:0]                    pace_read_bytes;
    logic          [          PACE_AHEAD_W:0]                    pace_ahead_sum;
    logic          [        PACE_AHEAD_W-1:0]                    pace_ahead_start;
    logic          [        PACE_AHEAD_W-1:0]                    pace_ahead_taken;
    logic          [        PACE_AHEAD_W-1:0]                    pace_ahead_drop;

    // Queue jobs and their delivery order
    assign lane_accept_ready[lane] = job_in_ready && open_in_ready;
    assign job_in.seq = accept_seq_q;
    assign job_in.seg = dispatch_all_job.seg;
    assign open_in.seq = accept_seq_q;
    assign open_in.tag = dispatch_all_job.tag;

    ppk_fifo #(
        .WIDTH($bits(ppk_dma_job_t)),
        .DEPTH(LANE_QUEUE)
    ) u_job_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (job_push[lane]),
        .in_ready (job_in_ready),
        .in_data  (job_in),
        .out_valid(job_out_valid),
        .out_ready(job_pop),
        .out_data (job_head),
        .count    (job_count)
    );

    ppk_fifo #(
        .WIDTH($bits(ppk_dma_open_t)),
        .DEPTH(OPEN_DEPTH)
    ) u_open_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (job_push[lane]),
        .in_ready (open_in_ready),
        .in_data  (open_in),
        .out_valid(open_valid),
        .out_ready(open_pop),
        .out_data (open_head),
        .count    (open_count)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        accept_seq_q <= '0;
      end else if (job_push[lane]) begin
        accept_seq_q <= accept_seq_q + 1'b1;
      end
    end

    // Cut the read at the block end, the segment end or the job's last beat
    assign offset = addr_q[WINDOW_W-1:0];
    assign seg_done = end_here_q && !split_q;
    assign last_offset = split_q ? {end_byte_q[WINDOW_W-1:BYTE_W] - 1'b1, {BYTE_W{1'b1}}} :
                         end_here_q ? end_byte_q : '1;
    assign next_index = seg_index_q + 1'b1;
    assign head_seg = job_head.seg;

    // Stop issuing for a killed job
    assign head_killed = kill_pending_q && job_out_valid && (job_head.seq == kill_seq_q);
    assign cand_killed[lane] = kill_pending_q && cand_valid_q && (cand_q.read.seq == kill_seq_q);
    assign cand_load = active_q && !head_killed && (!cand_valid_q || lane_take[lane]);
    assign job_pop = head_killed || (cand_load && seg_done && last_seg_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q <= 1'b0;
        cand_valid_q <= 1'b0;
      end else begin
        if (head_killed || (cand_load && seg_done && last_seg_q)) begin
          active_q <= 1'b0;
        end else if (!active_q && job_out_valid) begin
          active_q <= 1'b1;
        end
        if (cand_load) begin
          cand_valid_q <= 1'b1;
        end else if (lane_take[lane] || cand_killed[lane]) begin
          cand_valid_q <= 1'b0;
        end
      end
    end

    // Find where a new segment ends, in blocks past its first and the byte within the last
    assign load_index = active_q ? next_index : '0;
    assign load_next_index = load_index + 1'b1;
    assign seg_addr = head_seg[load_index].addr;
    assign seg_end = (SEG_LEN_W + 1)'(seg_addr[WINDOW_W-1:0]) +
                     (SEG_LEN_W + 1)'(head_seg[load_index].len) - 1'b1;
    assign load_end_here = (seg_end[SEG_LEN_W:WINDOW_W] == '0);
    assign load_last = (load_index == SEG_W'(SEGMENTS - 1)) ||
                       (head_seg[load_next_index].len == '0);

    // Walk the segments. The cut of the next read is decided when the walker steps, from the
    // segment end found at its load, so the step enable comes from registers alone. A read
    // never crosses a 256-byte block, so the block number either stays or moves to its
    // successor, which is kept ready a cycle ahead.
    assign walk_load = (!active_q && job_out_valid) || (cand_load && seg_done);
    assign walk_step = cand_load && !seg_done;

    always_ff @(posedge clk) begin
      if (walk_load) begin
        seg_index_q <= load_index;
        addr_q <= seg_addr;
        addr_block_next_q <= seg_addr[SEG_ADDR_W-1:WINDOW_W] + 1'b1;
        end_blocks_q <= seg_end[SEG_LEN_W:WINDOW_W];
        end_byte_q <= seg_end[WINDOW_W-1:0];
        end_here_q <= load_end_here;
        last_seg_q <= load_last;
        split_q <= load_last && load_end_here &&
                   (seg_end[WINDOW_W-1:BYTE_W] > seg_addr[WINDOW_W-1:BYTE_W]);
      end else if (walk_step && split_q) begin
        addr_q[WINDOW_W-1:0] <= {end_byte_q[WINDOW_W-1:BYTE_W], BYTE_W'(0)};
        split_q <= 1'b0;
      end else if (walk_step) begin
        addr_q <= {addr_block_next_q, WINDOW_W'(0)};
        addr_block_next_q <= addr_block_next_q + 1'b1;
        end_blocks_q <= end_blocks_q - 1'b1;
        end_here_q <= (end_blocks_q == END_BLOCK_W'(1));
        split_q <= last_seg_q && (end_blocks_q == END_BLOCK_W'(1)) &&
                   (end_byte_q[WINDOW_W-1:BYTE_W] != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (cand_load) begin
        cand_q.addr <= {addr_q[SEG_ADDR_W-1:BYTE_W], BYTE_W'(0)};
        cand_q.read.seq <= job_head.seq;
        cand_q.read.first <= offset[BYTE_W-1:0];
        cand_q.read.last_byte <= last_offset[BYTE_W-1:0];
        cand_q.read.beats_m1 <= last_offset[WINDOW_W-1:BYTE_W] - offset[WINDOW_W-1:BYTE_W];
        cand_q.read.job_last <= seg_done && last_seg_q;
      end
    end

    assign cand[lane] = cand_q;
    assign walk_active[lane] = active_q;
    assign walk_end_here[lane] = end_here_q;
    assign walk_split[lane] = split_q;

    // Remember which job to stop issuing
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kill_pending_q <= 1'b0;
        kill_seq_q <= '0;
      end else if (kill_set) begin
        kill_pending_q <= 1'b1;
        kill_seq_q <= kill_set_seq;
      end else if (!head_killed && !cand_killed[lane]) begin
        kill_pending_q <= 1'b0;
      end
    end

    // Keep issued reads in order, marking those of a stopped job
    assign info_push = lane_take[lane];
    assign info_push_drop = (kill_pending_q && (cand_q.read.seq == kill_seq_q)) ||
                            (kill_set && (cand_q.read.seq == kill_set_seq));
    assign info_head = info_q[info_read_ptr_q];
    assign head_dropped = info_drop_q[info_read_ptr_q];
    assign info_in_ready[lane] = (info_count_q != INFO_COUNT_W'(INFO_DEPTH));
    assign info_empty[lane] = (info_count_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        info_read_ptr_q <= '0;
        info_write_ptr_q <= '0;
        info_count_q <= '0;
        info_drop_q <= '0;
      end else begin
        if (info_push) begin
          info_write_ptr_q <= info_write_ptr_q + 1'b1;
        end
        if (info_pop) begin
          info_read_ptr_q <= info_read_ptr_q + 1'b1;
        end
        if (info_push != info_pop) begin
          info_count_q <= info_push ? info_count_q + 1'b1 : info_count_q - 1'b1;
        end
        for (int entry = 0; entry < INFO_DEPTH; entry++) begin
          if (kill_set && (info_seq_q[entry] == kill_set_seq)) begin
            info_drop_q[entry] <= 1'b1;
          end
        end
        if (info_push) begin
          info_drop_q[info_write_ptr_q] <= info_push_drop;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (info_push) begin
        info_q[info_write_ptr_q] <= cand_q.read;
        info_seq_q[info_write_ptr_q] <= cand_q.read.seq;
      end
    end

    // Shape each returned beat
    assign resp_here = lane_resp_here[lane];
    assign resp_error = axi_dma_rd_resp.resp[1];
    assign last_beat = (beat_index_q == info_head.beats_m1);
    assign beat_first = (beat_index_q == '0) ? info_head.first : '0;
    assign beat_end = last_beat ? info_head.last_byte : '1;
    assign out_free = !out_valid_q || lane_dma_payload_ready[lane];
    assign lane_resp_accept[lane] = head_dropped || (out_free && !inject_pending_q);
    assign info_pop = resp_fire && resp_here && axi_dma_rd_resp.last;
    assign data_load = resp_fire && resp_here && !head_dropped;
    assign inject_load = inject_pending_q && out_free && (reserve_q < limit_q);
    assign out_load = data_load || inject_load;
    assign out_last_load = data_load && (resp_error || (info_head.job_last && last_beat));
    assign open_pop = out_last_load || inject_load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_index_q <= '0;
      end else if (resp_fire && resp_here) begin
        beat_index_q <= axi_dma_rd_resp.last ? '0 : beat_index_q + 1'b1;
      end
    end

    always_comb begin
      out_next = '0;
      out_next.tag = open_head.tag;
      out_next.last = 1'b1;
      if (data_load && !resp_error) begin
        out_next.data  = axi_dma_rd_resp.data;
        out_next.first = beat_first;
        out_next.count = 6'(beat_end - beat_first) + 6'd1;
        out_next.last  = info_head.job_last && last_beat;
      end
      out_next.error = data_load && resp_error;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (out_free) begin
        out_valid_q <= out_load;
      end
    end

    always_ff @(posedge clk) begin
      if (out_load) begin
        out_q <= out_next;
      end
    end

    assign dma_lane_payload_valid[lane] = out_valid_q;
    assign dma_lane_payload[lane] = out_q;

    // Stop a job on a read error or an abort
    assign abort_take = lane_dma_abort[lane] && open_valid && !inject_pending_q &&
                        !(out_valid_q && out_q.last) && !out_last_load;
    assign kill_set = abort_take || (data_load && resp_error);
    assign kill_set_seq = abort_take ? open_head.seq : info_head.seq;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inject_pending_q <= 1'b0;
      end else if (abort_take) begin
        inject_pending_q <= 1'b1;
      end else if (inject_load) begin
        inject_pending_q <= 1'b0;
      end
    end

    // Count beats requested and not yet consumed
    assign reserve_add = (lane_take[lane] ? RESERVE_W'(cand_q.read.beats_m1) + 1'b1 : '0) +
                         RESERVE_W'(inject_load);
    assign reserve_sub = RESERVE_W'(lane_dma_beat_consumed[lane]) +
                         RESERVE_W'(resp_fire && resp_here && head_dropped);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserve_q <= '0;
      end else if ((reserve_add != '0) || (reserve_sub != '0)) begin
        reserve_q <= reserve_q + reserve_add - reserve_sub;
      end
    end

    assign reserve[lane]  = reserve_q;

    // Count the beats requested and not yet returned
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q <= '0;
      end else if (lane_take[lane] || (resp_fire && resp_here)) begin
        inflight_q <= inflight_q +
                      (lane_take[lane] ? INFLIGHT_W'(cand_q.read.beats_m1) + 1'b1 : '0) -
                      INFLIGHT_W'(resp_fire && resp_here);
      end
    end

    // Count the beats consumed over the last 352 cycles, two read latencies
    assign pace_bucket_in = pace_bucket_q + PACE_BUCKET_W'(lane_dma_beat_consumed[lane]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pace_bucket_q  <= '0;
        pace_history_q <= '0;
        pace_sum_q     <= '0;
      end else if (pace_step) begin
        pace_bucket_q <= '0;
        pace_history_q <= {pace_history_q[PACE_BUCKETS-2:0], pace_bucket_in};
        pace_sum_q     <= pace_sum_q + PACE_SUM_W'(pace_bucket_in) -
                          PACE_SUM_W'(pace_history_q[PACE_BUCKETS-1]);
      end else begin
        pace_bucket_q <= pace_bucket_in;
      end
    end

    // Count the bytes requested that a lane scanning four bytes a cycle would still hold one
    // latency from now. The count drops by four bytes a cycle. A read adds its bytes from the
    // time its data can start to return, which is later by the data channel's backlog. The
    // count saturates, since beats that are dropped free their reservation unscanned.
    assign pace_read_bytes = PACE_AHEAD_W'({cand_q.read.beats_m1, BYTE_W'(0)}) +
                             PACE_AHEAD_W'(cand_q.read.last_byte) + 1'b1 -
                             PACE_AHEAD_W'(cand_q.read.first);
    assign pace_ahead_left = (pace_ahead_q > PACE_AHEAD_W'(LANE_BYTES)) ?
                             pace_ahead_q - PACE_AHEAD_W'(LANE_BYTES) : '0;
    assign pace_ahead_drop = lane_dma_pace_hold[lane] ? pace_ahead_q : pace_ahead_left;
    assign pace_ahead_start = (pace_ahead_drop > PACE_AHEAD_W'(pace_bus_bytes)) ?
                              pace_ahead_drop : PACE_AHEAD_W'(pace_bus_bytes);
    assign pace_ahead_sum = (PACE_AHEAD_W + 1)'(pace_ahead_start) + (PACE_AHEAD_W + 1)'(pace_read_bytes);
    assign pace_ahead_taken = pace_ahead_sum[PACE_AHEAD_W] ? '1 : pace_ahead_sum[PACE_AHEAD_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pace_ahead_q <= '0;
      end else if (lane_take[lane]) begin
        pace_ahead_q <= pace_ahead_taken;
      end else begin
        pace_ahead_q <= pace_ahead_drop;
      end
    end

    // Hold a job's last read until what is ahead of it drains in about one read latency. The
    // beats consumed in the last 352 cycles are the half beats consumed in an average 176, so
    // the reserve is compared in half beats, with one and a half beats of slack. A lane that
    // has not been consuming is assumed to scan at least PACE_FLOOR_HALVES half beats in 176
    // cycles once its payload is there. Beats still in flight are not there, so the read is
    // also held until the bytes ahead, at the lane's full rate, leave one and a half beats
    // when it returns behind the data channel's backlog. With at most one beat reserved the
    // lane cannot hold more than the slack, which lets the read go once a stopped job's
    // beats have been dropped. Bursts of other IDs can be returned ahead of the lane's, so
    // its earlier beats may arrive just before the last one. The read therefore also waits
    // until at most six beats of the lane are still out, which the lane scans in 48 cycles.
    assign pace_rate = (pace_sum_q < PACE_SUM_W'(PACE_FLOOR_HALVES)) ?
                       PACE_HALF_W'(PACE_FLOOR_HALVES) : PACE_HALF_W'(pace_sum_q);
    assign pace_need = (PACE_HALF_W'(reserve_q) + PACE_HALF_W'(cand_q.read.beats_m1) + 1'b1) << 1;
    assign pace_ok = !cand_q.read.job_last ||
                     ((inflight_q <= INFLIGHT_W'(PACE_INFLIGHT_BEATS)) &&
                      (pace_need <= pace_rate + PACE_HALF_W'(PACE_SLACK_HALVES)) &&
                      (((PACE_AHEAD_W + 1)'(pace_ahead_q) <= pace_ahead_limit) ||
                       (reserve_q <= RESERVE_W'(1))));

    assign lane_eligible[lane] = cand_valid_q && !cand_killed[lane] && info_in_ready[lane] &&
                                 pace_ok &&
                                 ((reserve_q + RESERVE_W'(cand_q.read.beats_m1) + 1'b1) <=
                                  limit_q) && (outstanding_q < OUTSTANDING_W'(MAX_OUTSTANDING));
    assign lane_idle[lane] = !job_out_valid && !active_q && !cand_valid_q && info_empty[lane] &&
                             !open_valid && !out_valid_q && !inject_pending_q;

    /* verilator lint_off UNUSEDSIGNAL */
    // FIFO levels are covered by the ready outputs
    logic unused_counts;
    assign unused_counts = ^{job_count, open_count};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Pick one lane's read per cycle
  ppk_rr_arb #(
      .N(LANES)
  ) u_lane_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(lane_eligible),
      .advance(req_free),
      .grant  (lane_grant)
  );

  assign req_free  = !req_valid_q || axi_dma_rd_req_ready;
  assign req_load  = req_free && (lane_eligible != '0);
  assign lane_take = lane_grant & {LANES{req_free}};

  always_comb begin
    req_winner = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_grant[lane]) begin
        req_winner.addr = req_winner.addr | AXI_ADDR_W'(cand[lane].addr);
        req_winner.len  = req_winner.len | 8'(cand[lane].read.beats_m1);
        req_winner.tag  = req_winner.tag | CLIENT_TAG_W'(lane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= req_load;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q <= req_winner;
    end
  end

  assign dma_axi_rd_req_valid = req_valid_q;
  assign dma_axi_rd_req = req_q;

  // Count reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (req_load != resp_last_fire) begin
      outstanding_q <= req_load ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign dma_csr_idle = (lane_idle == '1) && !req_valid_q && (outstanding_q == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the lane, tag and segments of a job are used here
  ppk_job_t unused_job;
  assign unused_job = dispatch_all_job;
  logic unused_cfg;
  assign unused_cfg = ^{
    csr_all_cfg, reserve, info_empty, axi_dma_rd_resp.resp[0], walk_active, walk_end_here, walk_split
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
