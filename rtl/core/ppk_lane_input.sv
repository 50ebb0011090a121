// Lane input buffer, aligner and trimmer

module ppk_lane_input
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload from the DMA
    input  logic         payload_valid,
    output logic         payload_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Beats arrive in job order, so the tag is not needed
    input  ppk_payload_t payload,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         beat_consumed,
    output logic         payload_waiting,

    // Job start
    input  logic                       start_valid,
    output logic                       start_ready,
    input  logic                       start_entry,
    input  logic [     TAG_W-1:0]      start_tag,
    input  logic [    SLOT_W-1:0]      start_slot,
    input  logic                       start_bank,
    input  logic [     POS_W-1:0]      start_offset,
    input  logic [    MARK_W-1:0]      start_scan_from,
    input  logic [           7:0]      start_tail_len,
    input  logic [1:0][          5:0]  bank_replay,
    output logic                       run_entry,
    input  logic [TAIL_BYTES-1:0][7:0] run_tail,

    // Cycle budget
    input  logic [31:0] cycle_budget,
    output logic        dma_abort,

    // Presented bytes
    output logic                       beat_valid,
    input  logic                       beat_ready,
    output logic                       beat_entry,
    output logic [     TAG_W-1:0]      beat_tag,
    output logic [    SLOT_W-1:0]      beat_slot,
    output logic                       beat_bank,
    output logic [     POS_W-1:0]      beat_pos,
    output logic [           2:0]      beat_count,
    output logic [LANE_BYTES-1:0][7:0] beat_bytes,
    output logic                       beat_first,
    output logic                       beat_replay,
    output logic                       beat_last,

    // Job end, with the beat that carries last
    output logic              end_valid,
    output logic              end_entry,
    output logic [      31:0] end_bytes,
    output logic [MARK_W-1:0] end_pos,
    output logic              end_overlap,
    output logic [      15:0] end_mismatch,
    output logic              end_error,
    output logic              end_budget,

    // Performance
    output logic [2:0] perf_bytes,
    output logic       perf_first_byte,
    output logic       perf_scan,
    output logic       perf_replay,
    output logic       perf_running,
    output logic       perf_staged
);

  localparam int unsigned PTR_W = $clog2(INPUT_BUFFER_BEATS);
  localparam int unsigned COUNT_W = $clog2(INPUT_BUFFER_BEATS + 1);
  localparam int unsigned CURSOR_W = $clog2(WORD_BYTES + 1);
  localparam int unsigned TAIL_INDEX_W = $clog2(TAIL_BYTES);
  localparam int unsigned BYTE_W = $clog2(WORD_BYTES);

  typedef struct packed {
    logic [4:0] first;
    logic [5:0] count;
    logic       last;
    logic       error;
  } ppk_beat_meta_t;

  typedef struct packed {
    logic                  valid;
    logic [AXI_DATA_W-1:0] data;
    logic [CURSOR_W-1:0]   start;
    logic [CURSOR_W-1:0]   stop;
    logic                  last;
    logic                  error;
  } ppk_staged_t;

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_REPLAY,
    RUN_STREAM,
    RUN_FINISH,
    RUN_DRAIN
  } ppk_run_e;

  // Buffer state
  ppk_beat_meta_t                         meta_q          [INPUT_BUFFER_BEATS];
  logic           [       PTR_W-1:0]      write_ptr_q;
  logic           [       PTR_W-1:0]      read_ptr_q;
  logic           [     COUNT_W-1:0]      buffered_q;
  logic           [     COUNT_W-1:0]      lasts_q;
  logic                                   inflight_q;
  ppk_beat_meta_t                         land_meta_q;
  ppk_beat_meta_t                         push_meta;
  logic           [  AXI_DATA_W-1:0]      ram_data;
  logic                                   push;
  logic                                   issue;
  ppk_staged_t                            cur_q;
  ppk_staged_t                            next_q;
  ppk_staged_t                            landing;

  // Job state
  ppk_run_e                               state_q;
  ppk_run_e                               state_step;
  ppk_run_e                               state_next;
  logic                                   entry_q;
  logic           [       TAG_W-1:0]      tag_q;
  logic           [      SLOT_W-1:0]      slot_q;
  logic                                   bank_q;
  logic           [      MARK_W-1:0]      pos_q;
  logic           [      MARK_W-1:0]      scan_from_q;
  logic           [             7:0]      tail_len_q;
  logic           [             5:0]      replay_left_q;
  logic           [TAIL_INDEX_W-1:0]      replay_index_q;
  logic                                   first_pending_q;
  logic                                   byte_pending_q;
  logic                                   last_popped_q;
  logic           [            31:0]      cycles_q;
  logic                                   abort;
  logic                                   budget_hit_q;
  logic                                   start_take;
  logic                                   finishing;
  logic           [            31:0]      bytes_q;
  logic                                   overlap_q;
  logic           [            15:0]      mismatch_q;
  logic                                   error_q;

  // Step results
  logic                                   load_ok;
  logic                                   emit;
  logic           [             2:0]      emit_count;
  logic           [  LANE_BYTES-1:0][7:0] emit_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only an empty last beat sits at 2^32, and it carries no byte
  logic           [      MARK_W-1:0]      emit_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   emit_replay;
  logic                                   emit_last;
  logic           [             1:0]      pop_count;
  logic           [    CURSOR_W-1:0]      cur_take;
  logic           [    CURSOR_W-1:0]      next_take;
  logic           [      MARK_W-1:0]      pos_advance;
  logic                                   trim_seen;
  logic                                   trim_step;
  logic           [             2:0]      trim_mismatch;
  logic                                   popped_last;
  logic                                   popped_error;
  logic           [      MARK_W-1:0]      pos_after;
  logic           [            15:0]      mismatch_next;

  logic           [  AXI_DATA_W-1:0]      cur_data;
  logic           [  AXI_DATA_W-1:0]      next_data;
  logic           [      BYTE_W-1:0]      cur_start;
  logic           [      BYTE_W-1:0]      next_start;
  logic           [    CURSOR_W-1:0]      cur_left;
  logic           [    CURSOR_W-1:0]      next_left;
  logic           [      MARK_W-1:0]      scan_gap;
  logic                                   trimming;
  logic                                   in_tail;
  logic           [             5:0]      replay_limit;
  logic           [             5:0]      replay_count;

  assign payload_ready = 1'b1;
  assign push = payload_valid;

  // Buffer the beats
  ppk_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(INPUT_BUFFER_BEATS)
  ) u_buffer (
      .clk       (clk),
      .read      (issue),
      .read_addr (read_ptr_q),
      .read_data (ram_data),
      .write     (push),
      .write_addr(write_ptr_q),
      .write_data(payload.data)
  );

  always_comb begin
    push_meta.first = payload.first;
    push_meta.count = payload.count;
    push_meta.last  = payload.last;
    push_meta.error = payload.error;
  end

  always_ff @(posedge clk) begin
    if (push) begin
      meta_q[write_ptr_q] <= push_meta;
    end
  end

  // Prefetch into the two staging registers
  assign issue = (buffered_q != '0) && ((2'(!cur_q.valid) + 2'(!next_q.valid)) > 2'(inflight_q));
  assign beat_consumed = issue;

  always_comb begin
    landing.valid = inflight_q;
    landing.data  = ram_data;
    landing.start = CURSOR_W'(land_meta_q.first);
    landing.stop  = CURSOR_W'(land_meta_q.first) + CURSOR_W'(land_meta_q.count);
    landing.last  = land_meta_q.last;
    landing.error = land_meta_q.error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      buffered_q <= '0;
      lasts_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      buffered_q <= buffered_q + COUNT_W'(push) - COUNT_W'(issue);
      lasts_q <= lasts_q + COUNT_W'(push && payload.last) - COUNT_W'(popped_last);
      inflight_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      land_meta_q <= meta_q[read_ptr_q];
    end
  end

  assign payload_waiting = (buffered_q != '0) || inflight_q || next_q.valid;

  assign cur_data = cur_q.data;
  assign cur_start = BYTE_W'(cur_q.start);
  assign next_data = next_q.data;
  assign next_start = BYTE_W'(next_q.start);

  // Bytes left in the staged beats
  assign cur_left = cur_q.valid ? (cur_q.stop - cur_q.start) : '0;
  assign next_left = next_q.valid ? (next_q.stop - next_q.start) : '0;

  assign trimming = (pos_q < scan_from_q);
  assign scan_gap = scan_from_q - pos_q;
  assign in_tail = (scan_gap <= MARK_W'(tail_len_q));
  assign load_ok = !beat_valid || beat_ready;

  // Choose this cycle's step
  always_comb begin
    state_step = state_q;
    emit = 1'b0;
    emit_count = '0;
    emit_bytes = '0;
    emit_pos = pos_q;
    emit_replay = 1'b0;
    emit_last = 1'b0;
    pop_count = '0;
    cur_take = '0;
    next_take = '0;
    pos_advance = '0;
    trim_seen = 1'b0;
    trim_mismatch = '0;

    unique case (state_q)
      RUN_IDLE: begin
      end

      RUN_REPLAY: begin
        if (abort) begin
          state_step = RUN_FINISH;
        end else if (load_ok) begin
          emit = 1'b1;
          emit_replay = 1'b1;
          emit_count = (replay_left_q > 6'd4) ? 3'd4 : 3'(replay_left_q);
          emit_pos = scan_from_q - MARK_W'(replay_left_q);
          for (int offset = 0; offset < LANE_BYTES; offset++) begin
            emit_bytes[offset] = run_tail[replay_index_q+TAIL_INDEX_W'(offset)];
          end
          if (replay_left_q <= 6'd4) begin
            state_step = RUN_STREAM;
          end
        end
      end

      RUN_STREAM: begin
        if (abort) begin
          state_step = RUN_FINISH;
        end else if (!cur_q.valid) begin
          // Wait for payload
        end else if (cur_left == '0) begin
          if (!cur_q.last) begin
            pop_count = 2'd1;
          end else if (load_ok) begin
            emit = 1'b1;
            emit_last = 1'b1;
            pop_count = 2'd1;
            state_step = RUN_IDLE;
          end
        end else if (trimming) begin
          // Trimmed bytes are handled by the trim step below
        end else if (cur_left >= CURSOR_W'(LANE_BYTES)) begin
          if (load_ok) begin
            emit = 1'b1;
            emit_count = 3'(LANE_BYTES);
            cur_take = CURSOR_W'(LANE_BYTES);
            if (cur_left == CURSOR_W'(LANE_BYTES)) begin
              pop_count = 2'd1;
              emit_last = cur_q.last;
            end
          end
        end else if (cur_q.last) begin
          if (load_ok) begin
            emit = 1'b1;
            emit_count = 3'(cur_left);
            cur_take = cur_left;
            pop_count = 2'd1;
            emit_last = 1'b1;
          end
        end else if (next_q.valid) begin
          // Stitch the end of one beat to the start of the next
          if (load_ok) begin
            emit = 1'b1;
            cur_take = cur_left;
            next_take = CURSOR_W'(LANE_BYTES) - cur_left;
            if (next_left < next_take) begin
              next_take = next_left;
            end
            emit_count = 3'(cur_left + next_take);
            pop_count  = (next_take == next_left) ? 2'd2 : 2'd1;
            emit_last  = (next_take == next_left) && next_q.last;
          end
        end
        if (emit) begin
          pos_advance = MARK_W'(emit_count);
          emit_pos = trimming ? scan_from_q : pos_q;
          for (int offset = 0; offset < LANE_BYTES; offset++) begin
            if (CURSOR_W'(offset) < cur_left) begin
              emit_bytes[offset] = cur_data[8*BYTE_W'(cur_start+CURSOR_W'(offset))+:8];
            end else begin
              emit_bytes[offset] = next_data[8*BYTE_W'(next_start+CURSOR_W'(offset)-cur_left)+:8];
            end
          end
          if (emit_last) begin
            state_step = RUN_IDLE;
          end
        end
      end

      RUN_FINISH: begin
        if (load_ok) begin
          emit = 1'b1;
          emit_pos = trimming ? scan_from_q : pos_q;
          emit_last = 1'b1;
          if (last_popped_q || popped_last) begin
            state_step = RUN_IDLE;
          end else begin
            state_step = RUN_DRAIN;
          end
        end
      end

      RUN_DRAIN: begin
        if (cur_q.valid) begin
          pop_count = 2'd1;
          if (cur_q.last) begin
            state_step = RUN_IDLE;
          end
        end
      end

      default: begin
        state_step = RUN_IDLE;
      end
    endcase

    // Trim overlap bytes, also while the tail replays so a switch costs no extra cycle
    if (trim_step) begin
      trim_seen = 1'b1;
      if (!in_tail) begin
        // Skip bytes older than the restored tail, a beat at a time
        if ((scan_gap - MARK_W'(tail_len_q)) < MARK_W'(cur_left)) begin
          cur_take = CURSOR_W'(scan_gap - MARK_W'(tail_len_q));
        end else begin
          cur_take = cur_left;
        end
      end else begin
        // Compare overlap bytes with the tail
        cur_take = (cur_left > CURSOR_W'(LANE_BYTES)) ? CURSOR_W'(LANE_BYTES) : cur_left;
        if (scan_gap < MARK_W'(cur_take)) begin
          cur_take = CURSOR_W'(scan_gap);
        end
        for (int offset = 0; offset < LANE_BYTES; offset++) begin
          if (CURSOR_W'(offset) < cur_take) begin
            if (cur_data[8*BYTE_W'(cur_start+CURSOR_W'(offset))+:8] !=
                run_tail[TAIL_INDEX_W'(TAIL_BYTES - scan_gap + MARK_W'(offset))]) begin
              trim_mismatch = trim_mismatch + 1'b1;
            end
          end
        end
      end
      pos_advance = MARK_W'(cur_take);
      if ((cur_take == cur_left) && !cur_q.last) begin
        pop_count = 2'd1;
      end
    end
  end

  assign trim_step = ((state_q == RUN_REPLAY) || (state_q == RUN_STREAM)) && !abort &&
                     cur_q.valid && (cur_left != '0) && trimming;

  // Take the next job as soon as this one has shown its last beat
  assign finishing = emit && emit_last && (state_step == RUN_IDLE);
  always_comb begin
    state_next = state_step;
    if (start_take && (start_tail_len != '0)) begin
      state_next = RUN_REPLAY;
    end else if (start_take) begin
      state_next = RUN_STREAM;
    end
  end
  assign start_ready = (state_q == RUN_IDLE) || finishing;
  assign start_take = start_valid && start_ready;

  // Abort once the job has run for its budget
  assign abort = ((state_q == RUN_REPLAY) || (state_q == RUN_STREAM)) &&
                 (cycle_budget != '0) && (cycles_q >= cycle_budget);

  // The DMA is told only while the job's final beat is still to come
  assign dma_abort = abort && !budget_hit_q && (lasts_q == '0) && !(push && payload.last);

  assign popped_last = ((pop_count != '0) && cur_q.last) || ((pop_count == 2'd2) && next_q.last);
  assign popped_error = ((pop_count != '0) && cur_q.error) || ((pop_count == 2'd2) && next_q.error);

  // Consume staged beats and land the prefetched one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q.valid  <= 1'b0;
      next_q.valid <= 1'b0;
    end else begin
      ppk_staged_t cur_after;
      ppk_staged_t next_after;
      cur_after = cur_q;
      next_after = next_q;
      cur_after.start = cur_q.start + cur_take;
      next_after.start = next_q.start + next_take;
      if (pop_count == 2'd1) begin
        cur_after = next_after;
        next_after.valid = 1'b0;
      end else if (pop_count == 2'd2) begin
        cur_after.valid  = 1'b0;
        next_after.valid = 1'b0;
      end
      if (landing.valid) begin
        if (!cur_after.valid) begin
          cur_after = landing;
        end else begin
          next_after = landing;
        end
      end
      cur_q  <= cur_after;
      next_q <= next_after;
    end
  end

  // Job registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RUN_IDLE;
      entry_q <= 1'b0;
      tag_q <= '0;
      slot_q <= '0;
      bank_q <= 1'b0;
      pos_q <= '0;
      scan_from_q <= '0;
      tail_len_q <= '0;
      replay_left_q <= '0;
      replay_index_q <= '0;
      first_pending_q <= 1'b0;
      byte_pending_q <= 1'b0;
      last_popped_q <= 1'b0;
      cycles_q <= '0;
      budget_hit_q <= 1'b0;
      bytes_q <= '0;
      overlap_q <= 1'b0;
      mismatch_q <= '0;
      error_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (start_take) begin
        entry_q <= start_entry;
        tag_q <= start_tag;
        slot_q <= start_slot;
        bank_q <= start_bank;
        pos_q <= {1'b0, start_offset};
        scan_from_q <= start_scan_from;
        tail_len_q <= start_tail_len;
        replay_left_q <= replay_count;
        replay_index_q <= TAIL_INDEX_W'(7'(TAIL_BYTES) - 7'(replay_count));
        first_pending_q <= 1'b1;
        byte_pending_q <= 1'b1;
        last_popped_q <= 1'b0;
        cycles_q <= '0;
        budget_hit_q <= 1'b0;
        bytes_q <= '0;
        overlap_q <= 1'b0;
        mismatch_q <= '0;
        error_q <= 1'b0;
      end else begin
        cycles_q <= cycles_q + 1'b1;
        if (abort) begin
          budget_hit_q <= 1'b1;
        end
        if (emit) begin
          first_pending_q <= 1'b0;
        end
        if (emit && emit_replay) begin
          replay_left_q  <= replay_left_q - 6'(emit_count);
          replay_index_q <= replay_index_q + TAIL_INDEX_W'(emit_count);
        end
        pos_q <= pos_after;
        if (emit && !emit_replay) begin
          bytes_q <= bytes_q + 32'(emit_count);
          if (emit_count != '0) begin
            byte_pending_q <= 1'b0;
          end
        end
        if (trim_seen) begin
          overlap_q <= 1'b1;
        end
        mismatch_q <= mismatch_next;
        if (popped_last) begin
          last_popped_q <= 1'b1;
        end
        if (popped_error) begin
          error_q <= 1'b1;
        end
      end
    end
  end

  assign pos_after = pos_q + pos_advance;

  always_comb begin
    mismatch_next = mismatch_q + 16'(trim_mismatch);
    if (mismatch_next < mismatch_q) begin
      mismatch_next = '1;
    end
  end

  assign run_entry = entry_q;

  // Replay as much of the tail as the job's bank needs
  assign replay_limit = bank_replay[start_bank];
  assign replay_count = (start_tail_len > 8'(replay_limit)) ? replay_limit : 6'(start_tail_len);

  // Lane state hints
  assign perf_scan = emit && !emit_replay && (emit_count != '0);
  assign perf_replay = emit && emit_replay;
  assign perf_running = (state_q != RUN_IDLE);
  assign perf_staged = cur_q.valid;

  // Present the bytes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_entry <= 1'b0;
      beat_tag <= '0;
      beat_slot <= '0;
      beat_bank <= 1'b0;
      beat_pos <= '0;
      beat_count <= '0;
      beat_bytes <= '0;
      beat_first <= 1'b0;
      beat_replay <= 1'b0;
      beat_last <= 1'b0;
      perf_bytes <= '0;
      perf_first_byte <= 1'b0;
      end_valid <= 1'b0;
    end else begin
      if (load_ok) begin
        beat_valid <= emit;
      end
      if (emit) begin
        beat_entry <= entry_q;
        beat_tag <= tag_q;
        beat_slot <= slot_q;
        beat_bank <= bank_q;
        beat_pos <= POS_W'(emit_pos);
        beat_count <= emit_count;
        beat_bytes <= emit_bytes;
        beat_first <= first_pending_q;
        beat_replay <= emit_replay;
        beat_last <= emit_last;
      end
      perf_bytes <= (emit && !emit_replay) ? emit_count : '0;
      perf_first_byte <= emit && !emit_replay && (emit_count != '0) && byte_pending_q;
      end_valid <= emit && emit_last;
    end
  end

  // Report the finished job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_entry <= 1'b0;
      end_bytes <= '0;
      end_pos <= '0;
      end_overlap <= 1'b0;
      end_mismatch <= '0;
      end_error <= 1'b0;
      end_budget <= 1'b0;
    end else if (emit && emit_last) begin
      end_entry <= entry_q;
      end_bytes <= bytes_q + 32'(emit_count);
      end_pos <= (pos_after < scan_from_q) ? scan_from_q : pos_after;
      end_overlap <= overlap_q || trim_seen;
      end_mismatch <= mismatch_next;
      end_error <= error_q || popped_error;
      end_budget <= budget_hit_q || abort;
    end
  end

endmodule
