// Lane context load

module ppk_lane_ctx
  import ppk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] generation,

    // Queued jobs
    input logic                    alloc_valid,
    input logic                    alloc_entry,
    input logic [1:0]              entry_valid,
    input logic [1:0][  TAG_W-1:0] entry_tag,
    input logic [1:0][ SLOT_W-1:0] entry_slot,
    input logic [1:0][EPOCH_W-1:0] entry_epoch,
    input logic [1:0][  POS_W-1:0] entry_offset,
    input logic [1:0]              entry_flow_start,
    input logic [1:0]              entry_bank,
    input logic [1:0]              entry_bank_ready,
    input logic [1:0]              entry_track_turn,

    // Context beats from the cache
    input  logic          load_valid,
    output logic          load_ready,
    input  ppk_ctx_beat_t load_beat,

    // Class failure and entry beats for the tracker
    output logic          track_valid,
    input  logic          track_ready,
    output ppk_ctx_beat_t track_beat,

    // Class beats reach the tracker only once the job's restore is in
    input  logic [TAG_W-1:0] class_tag,
    output logic             class_allowed,

    // Tail replay into the approximate matcher's spare state set
    input  logic [1:0][5:0]    replay_need,
    output logic               replay_valid,
    input  logic               replay_ready,
    output ppk_approx_replay_t replay_beat,
    output logic               replay_live,
    input  logic               replay_release,
    input  logic [TAG_W-1:0]   replay_release_tag,

    // Tail folding
    output logic                       fold_bank,
    output logic [LANE_BYTES-1:0][7:0] fold_bytes,
    input  logic [LANE_BYTES-1:0][7:0] fold_folded,

    // Decisions per entry
    output logic [1:0]                      ctx_complete,
    output logic [1:0]                      ctx_ready,
    output logic [1:0][    MARK_W-1:0]      ctx_scan_from,
    output logic [1:0][           7:0]      ctx_tail_len,
    output logic [1:0]                      ctx_track_clear,
    output logic [1:0][  STATUS_W-1:0]      ctx_status,
    output logic [1:0]                      ctx_discard,
    output logic [1:0]                      ctx_loss_valid,
    output logic [1:0][     POS_W-1:0]      ctx_loss_offset,
    output logic [1:0][TAIL_BYTES-1:0][7:0] ctx_tail,
    output logic [1:0][TAIL_BYTES-1:0][7:0] ctx_tail_folded
);

  localparam int unsigned TRACK_FIFO_DEPTH = 2;
  localparam int unsigned BEAT_BYTES = WORD_W / 8;
  localparam int unsigned FOLD_STEPS = TAIL_BYTES / LANE_BYTES;
  localparam int unsigned FOLD_STEP_W = $clog2(FOLD_STEPS);
  localparam logic [MARK_W-1:0] RULE_SPAN = MARK_W'(MAX_RULE_SPAN);
  localparam int unsigned HALF_STEPS = FOLD_STEPS / 2;

  logic         [             1:0] header_q;
  logic         [             1:0] complete_q;
  logic         [             1:0] tail_first_q;
  logic         [             1:0] tail_second_q;
  logic         [             1:0] restored_q;
  logic         [             1:0] restored_delay_q;
  logic         [             1:0] class_ready_q;
  logic                            fold_stall;
  logic                            replay_entry_q;
  logic                            replay_seen_q;
  logic                            replay_sent_q;
  logic         [             2:0] replay_step_q;
  logic         [             6:0] replay_count;
  logic         [             6:0] replay_index;
  logic         [TAIL_BYTES-1:0][7:0] replay_tail;
  logic         [TAIL_BYTES-1:0][7:0] replay_tail_folded;
  logic         [LANE_BYTES-1:0] replay_valid_bytes;
  logic         [LANE_BYTES-1:0][7:0] replay_bytes;
  logic         [LANE_BYTES-1:0][7:0] replay_folded;
  logic                            replay_advance;
  logic                            replay_take;
  logic                            track_pop_last;
  logic                            track_drop;
  logic         [             1:0] folded_q;
  logic                            fold_busy_q;
  logic                            fold_entry_q;
  logic         [ FOLD_STEP_W-1:0] fold_step_q;
  logic         [             1:0] fold_need;
  logic         [TAIL_BYTES*8-1:0] fold_tail;

  logic                            match_entry;
  logic                            match_valid;
  logic                            take;
  logic                            track_push;
  logic                            track_push_ready;
  logic                            track_out_valid;
  logic                            track_allowed;
  /* verilator lint_off UNUSEDSIGNAL */
  // Counts, flow and reserved fields of the header do not steer the job
  ppk_ctx_hdr_t                    header;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            continuing;
  logic                            gap;
  logic                            reset_state;
  logic                            loss;
  logic         [      MARK_W-1:0] loss_end;
  logic         [      MARK_W-1:0] next_offset;
  logic         [    STATUS_W-1:0] header_status;
  logic         [             7:0] header_tail_len;

  // Find the job that the beat belongs to
  always_comb begin
    match_valid = 1'b0;
    match_entry = 1'b0;
    for (int index = 0; index < 2; index++) begin
      if (entry_valid[index] && (entry_tag[index] == load_beat.tag)) begin
        match_valid = 1'b1;
        match_entry = index[0];
      end
    end
  end

  assign load_ready = track_push_ready;
  assign take = load_valid && load_ready;
  // Entries of a job that clears the tracker are dropped here. They can now arrive after the
  // tracker has taken the job, and its clear would no longer remove them.
  assign track_drop = match_valid && ctx_track_clear[match_entry] &&
                      (load_beat.index >= CTX_BEAT_W'(CTX_ENTRY_BEAT));
  assign track_push = take && (load_beat.index >= CTX_BEAT_W'(CTX_FAIL_BEAT)) && !track_drop;

  // Forward class failures and tracker entries
  ppk_fifo #(
      .WIDTH($bits(ppk_ctx_beat_t)),
      .DEPTH(TRACK_FIFO_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (track_push),
      .in_ready (track_push_ready),
      .in_data  (load_beat),
      .out_valid(track_out_valid),
      .out_ready(track_valid && track_ready),
      .out_data (track_beat),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready is enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold a job's beats until the job ahead of it has gone to the tracker
  // Taking a job sweeps every entry of another tag than that job and the one before it, so
  // entries restored earlier for the job after it would be lost.
  always_comb begin
    track_allowed = 1'b1;
    for (int index = 0; index < 2; index++) begin
      if (entry_valid[index] && (entry_tag[index] == track_beat.tag)) begin
        track_allowed = entry_track_turn[index];
      end
    end
  end

  assign track_valid = track_out_valid && track_allowed;
  assign track_pop_last = track_valid && track_ready && track_beat.last;

  // Release a job's class beats two cycles after its last restore beat has gone to the
  // tracker, which leaves the tracker time to write the restored entries
  always_comb begin
    class_allowed = 1'b1;
    for (int index = 0; index < 2; index++) begin
      if (entry_valid[index] && (entry_tag[index] == class_tag)) begin
        class_allowed = class_ready_q[index];
      end
    end
  end

  // Decide how the job continues the flow
  assign header = load_beat.data;

  always_comb begin
    continuing = header.valid && !load_beat.error && !entry_flow_start[match_entry] &&
                 (header.generation == generation);
    next_offset = {header.next_offset_top, header.next_offset};
    gap = continuing && ({1'b0, entry_offset[match_entry]} > next_offset);
    reset_state = continuing && ((header.slot != entry_slot[match_entry]) ||
                                 (header.epoch != entry_epoch[match_entry]));
    loss_end = {1'b0, header.loss_offset} + RULE_SPAN;
    loss = continuing && !gap && header.loss_valid &&
           ({1'b0, entry_offset[match_entry]} < loss_end);
  end

  always_comb begin
    header_status = '0;
    header_status[ST_GAP] = gap;
    header_status[ST_STATE_RESET] = reset_state;
    header_status[ST_CTX_ERROR] = load_beat.error;
    header_status[ST_STATE_LOSS] = loss;
    header_tail_len = 8'd0;
    if (continuing && !gap) begin
      header_tail_len = (header.tail_len > 8'(TAIL_BYTES)) ? 8'(TAIL_BYTES) : header.tail_len;
    end
  end

  for (genvar index = 0; index < 2; index++) begin : g_entry
    logic                       take_entry;
    logic                       fold_entry;
    logic [TAIL_BYTES-1:0][7:0] tail_q;
    logic [TAIL_BYTES-1:0][7:0] tail_folded_q;

    assign take_entry = take && match_valid && (match_entry == index[0]);
    assign fold_entry = fold_busy_q && (fold_entry_q == index[0]);

    // Record the decision at the header. A later beat with an error makes the job discard;
    // on a tail beat it also drops the tail and the tracker state, since the job has not
    // started yet.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        header_q[index] <= 1'b0;
        complete_q[index] <= 1'b0;
        tail_first_q[index] <= 1'b0;
        tail_second_q[index] <= 1'b0;
        restored_q[index] <= 1'b0;
        restored_delay_q[index] <= 1'b0;
        class_ready_q[index] <= 1'b0;
        ctx_scan_from[index] <= '0;
        ctx_tail_len[index] <= '0;
        ctx_track_clear[index] <= 1'b0;
        ctx_status[index] <= '0;
        ctx_discard[index] <= 1'b0;
        ctx_loss_valid[index] <= 1'b0;
        ctx_loss_offset[index] <= '0;
      end else begin
        restored_delay_q[index] <= restored_q[index];
        class_ready_q[index] <= restored_q[index] && restored_delay_q[index];
        if (alloc_valid && (alloc_entry == index[0])) begin
          header_q[index] <= 1'b0;
          complete_q[index] <= 1'b0;
          tail_first_q[index] <= 1'b0;
          tail_second_q[index] <= 1'b0;
          restored_q[index] <= 1'b0;
          restored_delay_q[index] <= 1'b0;
          class_ready_q[index] <= 1'b0;
        end
        if (track_pop_last && (track_beat.tag == entry_tag[index]) && entry_valid[index]) begin
          restored_q[index] <= 1'b1;
        end
        if (take_entry) begin
          if (load_beat.index == CTX_BEAT_W'(CTX_TAIL_BEAT)) begin
            tail_first_q[index] <= 1'b1;
          end
          if (load_beat.index == CTX_BEAT_W'(CTX_TAIL_BEAT + 1)) begin
            tail_second_q[index] <= 1'b1;
          end
          if ((load_beat.index != CTX_BEAT_W'(CTX_HDR_BEAT)) && load_beat.error) begin
            ctx_status[index][ST_CTX_ERROR] <= 1'b1;
            ctx_discard[index] <= 1'b1;
            if (load_beat.index < CTX_BEAT_W'(CTX_FAIL_BEAT)) begin
              ctx_tail_len[index] <= '0;
              ctx_track_clear[index] <= 1'b1;
            end
          end
          if (load_beat.last) begin
            complete_q[index] <= 1'b1;
          end
          if (load_beat.last && !track_push) begin
            restored_q[index] <= 1'b1;
          end
          if (load_beat.index == CTX_BEAT_W'(CTX_HDR_BEAT)) begin
            header_q[index] <= 1'b1;
            ctx_scan_from[index] <= (continuing && !gap) ? next_offset :
                                                           {1'b0, entry_offset[match_entry]};
            ctx_tail_len[index] <= header_tail_len;
            ctx_track_clear[index] <= !continuing || gap || reset_state;
            ctx_status[index] <= header_status;
            ctx_discard[index] <= load_beat.error;
            ctx_loss_valid[index] <= continuing && !gap && header.loss_valid;
            ctx_loss_offset[index] <= header.loss_offset;
          end
        end
      end
    end

    // Keep the restored tail and its folded copy
    always_ff @(posedge clk) begin
      if (take_entry && (load_beat.index == CTX_BEAT_W'(CTX_TAIL_BEAT))) begin
        tail_q[BEAT_BYTES-1:0] <= load_beat.data;
      end
      if (take_entry && (load_beat.index == CTX_BEAT_W'(CTX_TAIL_BEAT + 1))) begin
        tail_q[TAIL_BYTES-1:BEAT_BYTES] <= load_beat.data;
      end
      if (fold_entry) begin
        for (int position = 0; position < LANE_BYTES; position++) begin
          tail_folded_q[LANE_BYTES*fold_step_q+position] <= fold_folded[position];
        end
      end
    end

    assign ctx_tail[index] = tail_q;
    assign ctx_tail_folded[index] = tail_folded_q;
  end

  // Fold the tail from its first beat on, once the job's decoder bank holds its slot. The
  // second half waits for the second tail beat.
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      fold_need[index] = entry_valid[index] && header_q[index] && tail_first_q[index] &&
                         !folded_q[index] && (ctx_tail_len[index] != '0) && entry_bank_ready[index];
    end
  end

  assign fold_stall = (fold_step_q >= FOLD_STEP_W'(HALF_STEPS)) && !tail_second_q[fold_entry_q];

  assign fold_bank  = entry_bank[fold_entry_q];

  assign fold_tail  = ctx_tail[fold_entry_q];

  // Take the replayed entry's tail whole, since Icarus selects one variable index at a time
  assign replay_tail = ctx_tail[replay_entry_q];
  assign replay_tail_folded = ctx_tail_folded[replay_entry_q];
  assign fold_bytes = fold_tail[8*LANE_BYTES*fold_step_q+:8*LANE_BYTES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      folded_q <= '0;
      fold_busy_q <= 1'b0;
      fold_entry_q <= 1'b0;
      fold_step_q <= '0;
    end else begin
      if (alloc_valid) begin
        folded_q[alloc_entry] <= 1'b0;
      end
      if (!fold_busy_q) begin
        if (fold_need != '0) begin
          fold_busy_q  <= 1'b1;
          fold_entry_q <= !fold_need[0];
          fold_step_q  <= '0;
        end
      end else if (!fold_stall) begin
        fold_step_q <= fold_step_q + 1'b1;
        if (fold_step_q == FOLD_STEP_W'(FOLD_STEPS - 1)) begin
          fold_busy_q <= 1'b0;
          folded_q[fold_entry_q] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      ctx_ready[index] = header_q[index] && ((ctx_tail_len[index] == '0) || folded_q[index]);
    end
  end

  assign ctx_complete = complete_q;

  // Replay each job's tail into the matcher in allocation order, which is also the order in
  // which the jobs start. Move on when the matcher takes or drops the replay, or when the job
  // has left the queue without sending the matcher a byte.
  always_comb begin
    logic [5:0] need;
    need = replay_need[entry_bank[replay_entry_q]];
    replay_count = (7'(ctx_tail_len[replay_entry_q]) < 7'(need)) ? 7'(ctx_tail_len[replay_entry_q]) :
                                                                   7'(need);
    replay_index = 7'(TAIL_BYTES) - replay_count + {2'b0, replay_step_q, 2'b0};
    replay_beat.tag = entry_tag[replay_entry_q];
    replay_beat.bank = entry_bank[replay_entry_q];
    replay_beat.first = (replay_step_q == '0);
    replay_beat.last = ({2'b0, replay_step_q, 2'b0} + 7'(LANE_BYTES)) >= replay_count;
    // Zero the unused bytes, since a job without a tail can still be taking tail beats
    for (int position = 0; position < LANE_BYTES; position++) begin
      replay_valid_bytes[position] = ({2'b0, replay_step_q, 2'b0} + 7'(position)) < replay_count;
      replay_bytes[position] = replay_tail[6'(replay_index + 7'(position))] &
                               {8{replay_valid_bytes[position]}};
      replay_folded[position] = replay_tail_folded[6'(replay_index + 7'(position))] &
                                {8{replay_valid_bytes[position]}};
    end
    replay_beat.byte_valid = replay_valid_bytes;
    replay_beat.bytes = replay_bytes;
    replay_beat.folded = replay_folded;
  end

  assign replay_live = entry_valid[replay_entry_q];
  assign replay_valid = replay_live && !replay_sent_q && ctx_ready[replay_entry_q] &&
                        entry_bank_ready[replay_entry_q];
  assign replay_take = replay_valid && replay_ready;
  assign replay_advance = replay_seen_q && (!entry_valid[replay_entry_q] ||
      (alloc_valid && (alloc_entry == replay_entry_q)) ||
      (replay_release && (replay_release_tag == entry_tag[replay_entry_q])));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_entry_q <= 1'b0;
      replay_seen_q <= 1'b0;
      replay_sent_q <= 1'b0;
      replay_step_q <= '0;
    end else if (replay_advance) begin
      replay_entry_q <= !replay_entry_q;
      replay_seen_q <= 1'b0;
      replay_sent_q <= 1'b0;
      replay_step_q <= '0;
    end else begin
      if (entry_valid[replay_entry_q]) begin
        replay_seen_q <= 1'b1;
      end
      if (replay_take) begin
        replay_step_q <= replay_step_q + 1'b1;
        if (replay_beat.last) begin
          replay_sent_q <= 1'b1;
        end
      end
    end
  end

endmodule
