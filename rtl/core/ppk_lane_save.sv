// Lane job end and context save

module ppk_lane_save
  import ppk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] generation,

    // Job to finish, taken whole at start so that its queue place can be freed
    input  logic                                 start_valid,
    output logic                                 start_ready,
    input  logic           [     TAG_W-1:0]      job_tag,
    input  logic           [    FLOW_W-1:0]      job_flow_id,
    input  logic           [    SLOT_W-1:0]      job_slot,
    input  logic           [   EPOCH_W-1:0]      job_epoch,
    input  ppk_save_kind_e                       job_kind,
    input  logic           [  STATUS_W-1:0]      job_status,
    input  logic           [    MARK_W-1:0]      job_next_offset,
    input  logic           [     POS_W-1:0]      job_last_offset,
    input  logic                                 job_loss_valid,
    input  logic           [     POS_W-1:0]      job_loss_offset,
    input  logic           [          31:0]      job_bytes,
    input  logic           [          15:0]      job_mismatch,
    input  logic           [TAIL_BYTES-1:0][7:0] job_tail,
    input  logic           [           7:0]      job_tail_len,
    input  logic                                 job_fits,

    // Tracker save
    output logic                      track_req_valid,
    input  logic                      track_req_ready,
    output logic          [TAG_W-1:0] track_req_tag,
    input  logic                      track_valid,
    output logic                      track_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The job's own tag goes out, and the tracker sends no errors
    input  ppk_ctx_beat_t             track_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [      7:0] track_count,
    input  logic                      track_decided,
    input  logic                      track_dropped,

    // Context save
    output logic          ctx_req_valid,
    input  logic          ctx_req_ready,
    output ppk_save_req_t ctx_req,
    output logic          ctx_valid,
    input  logic          ctx_ready,
    output ppk_ctx_beat_t ctx_beat,
    input  logic          ctx_done,

    // Result writer
    output logic           result_valid,
    input  logic           result_ready,
    output ppk_lane_done_t result,
    output logic             saved_valid,
    output logic [TAG_W-1:0] saved_tag,

    // Save progress
    output logic streaming,
    output logic busy
);

  localparam logic [STATUS_W-1:0] LOSS_MASK = (STATUS_W'(1) << ST_RETRIGGER) |
                                              (STATUS_W'(1) << ST_OVERFLOW) |
                                              (STATUS_W'(1) << ST_DMA_ERROR) |
                                              (STATUS_W'(1) << ST_BUDGET);
  localparam int unsigned BEAT_BYTES = WORD_W / 8;

  typedef enum logic [2:0] {
    SAVE_IDLE,
    SAVE_REQUEST,
    SAVE_ENTRIES,
    SAVE_TAIL_LOW,
    SAVE_TAIL_HIGH,
    SAVE_HEADER,
    SAVE_WAIT,
    SAVE_RESULT
  } ppk_save_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]           tag;
    logic [FLOW_W-1:0]          flow_id;
    logic [SLOT_W-1:0]          slot;
    logic [EPOCH_W-1:0]         epoch;
    ppk_save_kind_e             kind;
    logic [STATUS_W-1:0]        status;
    logic [MARK_W-1:0]          next_offset;
    logic [POS_W-1:0]           last_offset;
    logic                       loss_valid;
    logic [POS_W-1:0]           loss_offset;
    logic [31:0]                bytes;
    logic [15:0]                mismatch;
    logic [TAIL_BYTES-1:0][7:0] tail;
    logic [7:0]                 tail_len;
  } ppk_save_job_t;

  ppk_save_job_t                  job_q;
  ppk_save_state_e                state_q;
  logic                           track_req_done_q;
  logic                           ctx_req_done_q;
  logic                           ctx_done_q;
  logic            [         7:0] count_q;
  logic                           dropped_q;
  logic                           result_pending_q;
  logic                           result_sent_q;
  logic                           ahead_valid_q;
  logic                           ahead_sent_q;
  ppk_lane_done_t                 ahead_q;
  logic                           ahead;
  logic                           own_ahead;
  logic                           early;
  logic                           write;
  logic            [STATUS_W-1:0] status;
  logic                           loss;
  ppk_ctx_hdr_t                   header;

  logic                           beat_valid;
  logic                           beat_ready;
  ppk_ctx_beat_t                  beat;

  assign write = (job_q.kind == SAVE_WRITE);
  assign start_ready = (state_q == SAVE_IDLE);

  // Report at the take a job whose save cannot drop an entry, or whose dropped flag is unused
  assign early = (job_kind != SAVE_WRITE) || job_fits;

  // Report the next job ahead of its save once the save's own job has been reported, so that
  // a short job queued behind a long save is not held by that job's entry stream
  assign ahead = start_valid && !start_ready && early && result_sent_q && !result_pending_q &&
                 !ahead_valid_q && !ahead_sent_q;

  // Tell a report taken ahead for the running job, which its save must not outlast
  assign own_ahead = ahead_valid_q && !ahead_sent_q;

  // Final status and loss mark
  always_comb begin
    status = job_q.status;
    if (write && dropped_q) begin
      status[ST_OVERFLOW] = 1'b1;
    end
    loss = ((status & LOSS_MASK) != '0);
  end

  always_comb begin
    header = '0;
    header.valid = 1'b1;
    header.loss_valid = loss || job_q.loss_valid;
    header.slot = job_q.slot;
    header.epoch = job_q.epoch;
    header.entry_count = count_q;
    header.generation = generation;
    header.next_offset_top = job_q.next_offset[POS_W];
    header.next_offset = job_q.next_offset[POS_W-1:0];
    header.loss_offset = loss ? job_q.last_offset : job_q.loss_offset;
    header.flow_id = 32'(job_q.flow_id);
    header.tail_len = job_q.tail_len;
  end

  // Requests
  assign track_req_valid = (state_q == SAVE_REQUEST) && !track_req_done_q;
  assign track_req_tag = job_q.tag;
  assign ctx_req_valid = (state_q == SAVE_REQUEST) && !ctx_req_done_q;
  assign ctx_req.tag = job_q.tag;
  assign ctx_req.flow_id = job_q.flow_id;
  assign ctx_req.kind = job_q.kind;

  // Beats: tracker beats first, then the tail and the header last
  always_comb begin
    beat_valid = 1'b0;
    beat = '0;
    beat.tag = job_q.tag;
    track_ready = 1'b0;
    unique case (state_q)
      SAVE_ENTRIES: begin
        beat_valid  = write && track_valid;
        beat.index  = track_beat.index;
        beat.data   = track_beat.data;
        track_ready = write ? beat_ready : 1'b1;
      end
      SAVE_TAIL_LOW: begin
        beat_valid = 1'b1;
        beat.index = CTX_BEAT_W'(CTX_TAIL_BEAT);
        beat.data  = job_q.tail[BEAT_BYTES-1:0];
      end
      SAVE_TAIL_HIGH: begin
        beat_valid = 1'b1;
        beat.index = CTX_BEAT_W'(CTX_TAIL_BEAT + 1);
        beat.data  = job_q.tail[TAIL_BYTES-1:BEAT_BYTES];
      end
      SAVE_HEADER: begin
        beat_valid = 1'b1;
        beat.index = CTX_BEAT_W'(CTX_HDR_BEAT);
        beat.data  = header;
        beat.last  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  ppk_skid #(
      .WIDTH($bits(ppk_ctx_beat_t))
  ) u_save_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(ctx_valid),
      .out_ready(ctx_ready),
      .out_data (ctx_beat)
  );

  // Take the job's fields
  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      job_q.tag <= job_tag;
      job_q.flow_id <= job_flow_id;
      job_q.slot <= job_slot;
      job_q.epoch <= job_epoch;
      job_q.kind <= job_kind;
      job_q.status <= job_status;
      job_q.next_offset <= job_next_offset;
      job_q.last_offset <= job_last_offset;
      job_q.loss_valid <= job_loss_valid;
      job_q.loss_offset <= job_loss_offset;
      job_q.bytes <= job_bytes;
      job_q.mismatch <= job_mismatch;
      job_q.tail <= job_tail;
      job_q.tail_len <= job_tail_len;
    end
  end

  // Step through the save
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SAVE_IDLE;
      track_req_done_q <= 1'b0;
      ctx_req_done_q <= 1'b0;
      ctx_done_q <= 1'b0;
      count_q <= '0;
      dropped_q <= 1'b0;
      result_pending_q <= 1'b0;
      result_sent_q <= 1'b0;
      ahead_valid_q <= 1'b0;
      ahead_sent_q <= 1'b0;
    end else begin
      if (ahead_valid_q && result_ready) begin
        ahead_valid_q <= 1'b0;
      end else if (result_valid && result_ready) begin
        result_pending_q <= 1'b0;
      end
      if (ahead) begin
        ahead_valid_q <= 1'b1;
        ahead_sent_q <= 1'b1;
      end
      if (ctx_done) begin
        ctx_done_q <= 1'b1;
      end
      if (track_decided && (state_q != SAVE_IDLE) && !result_sent_q) begin
        dropped_q <= track_dropped;
        result_pending_q <= 1'b1;
        result_sent_q <= 1'b1;
      end
      unique case (state_q)
        SAVE_IDLE: begin
          if (start_valid) begin
            state_q <= SAVE_REQUEST;
            track_req_done_q <= 1'b0;
            ctx_req_done_q <= 1'b0;
            ctx_done_q <= 1'b0;
            count_q <= '0;
            dropped_q <= 1'b0;
            result_pending_q <= early && !ahead_sent_q;
            result_sent_q <= early;
            ahead_sent_q <= 1'b0;
          end
        end
        SAVE_REQUEST: begin
          if (track_req_valid && track_req_ready) begin
            track_req_done_q <= 1'b1;
          end
          if (ctx_req_valid && ctx_req_ready) begin
            ctx_req_done_q <= 1'b1;
          end
          if ((track_req_done_q || track_req_ready) && (ctx_req_done_q || ctx_req_ready)) begin
            state_q <= SAVE_ENTRIES;
          end
        end
        SAVE_ENTRIES: begin
          if (track_valid && track_ready && track_beat.last) begin
            count_q <= track_count;
            if (write) begin
              state_q <= SAVE_TAIL_LOW;
            end else begin
              state_q <= SAVE_WAIT;
            end
          end
        end
        SAVE_TAIL_LOW: begin
          if (beat_ready) begin
            state_q <= SAVE_TAIL_HIGH;
          end
        end
        SAVE_TAIL_HIGH: begin
          if (beat_ready) begin
            state_q <= SAVE_HEADER;
          end
        end
        SAVE_HEADER: begin
          if (beat_ready) begin
            state_q <= SAVE_WAIT;
          end
        end
        SAVE_WAIT: begin
          if (ctx_done || ctx_done_q) begin
            state_q <= SAVE_RESULT;
          end
        end
        SAVE_RESULT: begin
          if (result_sent_q && (!own_ahead || result_ready) &&
              (!result_pending_q || (result_ready && !ahead_valid_q))) begin
            state_q <= SAVE_IDLE;
          end
        end
        default: begin
          state_q <= SAVE_IDLE;
        end
      endcase
    end
  end

  // Register the report of the next job
  always_ff @(posedge clk) begin
    if (ahead) begin
      ahead_q.tag <= job_tag;
      ahead_q.status <= job_status;
      ahead_q.bytes_scanned <= job_bytes;
      ahead_q.overlap_mismatch <= job_mismatch;
    end
  end

  // Report the job once the dropped flag is known, while the save goes on. The ahead register
  // goes first, because it holds either the running job's own report or one raised only after
  // that report was taken.
  assign result_valid = result_pending_q || ahead_valid_q;
  always_comb begin
    if (ahead_valid_q) begin
      result = ahead_q;
    end else begin
      result.tag = job_q.tag;
      result.status = status;
      result.bytes_scanned = job_q.bytes;
      result.overlap_mismatch = job_q.mismatch;
    end
  end

  // Tell the result writer that the job's context save was taken
  assign saved_valid = ctx_done && (state_q != SAVE_IDLE);
  assign saved_tag = job_q.tag;

  // Until the tracker beats have streamed, the tracker must keep this job's entries
  assign streaming = (state_q == SAVE_REQUEST) || (state_q == SAVE_ENTRIES);
  assign busy = (state_q != SAVE_IDLE);

endmodule
