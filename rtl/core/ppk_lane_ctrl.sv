// Lane job queue and table banks

module ppk_lane_ctrl
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch
    input  logic            dispatch_valid,
    output logic            dispatch_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Addresses, segments and result fields belong to the DMA and the result writer
    input  ppk_job_t        dispatch_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output ppk_lane_banks_t banks,
    input  logic [1:0]      approx_busy,

    // Bank fills
    output logic          fill_valid,
    input  logic          fill_ready,
    output ppk_fill_req_t fill,
    input  logic          table_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank and the last beat of a fill matter here
    input  ppk_table_wr_t table_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queued jobs
    output logic                    alloc_valid,
    output logic                    alloc_entry,
    output logic [1:0]              entry_valid,
    output logic [1:0][  TAG_W-1:0] entry_tag,
    output logic [1:0][ SLOT_W-1:0] entry_slot,
    output logic [1:0][EPOCH_W-1:0] entry_epoch,
    output logic [1:0][  POS_W-1:0] entry_offset,
    output logic [1:0]              entry_flow_start,
    output logic [1:0]              entry_bank,
    output logic [1:0]              entry_bank_ready,
    output logic [1:0]              entry_track_turn,

    // Context decisions
    input logic                     ctx_known_valid,
    input logic [  TAG_W-1:0]       ctx_known_tag,
    input logic [1:0]               ctx_complete,
    input logic [1:0]               ctx_ready,
    input logic [1:0][  MARK_W-1:0] ctx_scan_from,
    input logic [1:0][         7:0] ctx_tail_len,
    input logic [1:0]               ctx_track_clear,
    input logic [1:0][STATUS_W-1:0] ctx_status,
    input logic [1:0]               ctx_discard,
    input logic [1:0]               ctx_loss_valid,
    input logic [1:0][   POS_W-1:0] ctx_loss_offset,

    // Job start
    output logic              start_valid,
    input  logic              start_ready,
    output logic              start_entry,
    output logic [ TAG_W-1:0] start_tag,
    output logic [SLOT_W-1:0] start_slot,
    output logic              start_bank,
    output logic [ POS_W-1:0] start_offset,
    output logic [MARK_W-1:0] start_scan_from,
    output logic [       7:0] start_tail_len,

    // Scan end
    input logic              end_valid,
    input logic              end_entry,
    input logic [      31:0] end_bytes,
    input logic [MARK_W-1:0] end_pos,
    input logic              end_overlap,
    input logic [      15:0] end_mismatch,
    input logic              end_error,
    input logic              end_budget,
    input logic              payload_waiting,
    input logic [       2:0] perf_bytes,
    input logic              perf_first_byte,
    input logic              perf_scan,
    input logic              perf_replay,
    input logic              perf_running,
    input logic              perf_staged,
    input logic              perf_held,
    input logic              perf_hold_verifier,
    input logic              perf_hold_history,
    input logic              perf_hold_tracker,
    // Registered at the tracker and the verifier, so a cycle behind the others
    input logic              perf_mark_wait,
    input logic              perf_event_wait,

    // Tracker job and done
    output logic            track_job_valid,
    input  logic            track_job_ready,
    output ppk_track_job_t  track_job,
    output logic            track_job_sent,
    input  logic            track_done_valid,
    output logic            track_done_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Jobs finish in order, so the tag is checked by assertion only
    input  ppk_track_done_t track_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Verifier side
    output logic       verify_entry,
    output logic       verify_active,
    input  logic [1:0] merge_done,

    // Job end
    output logic                          save_valid,
    input  logic                          save_ready,
    output logic           [   TAG_W-1:0] save_tag,
    output logic           [  FLOW_W-1:0] save_flow_id,
    output logic           [  SLOT_W-1:0] save_slot,
    output logic           [ EPOCH_W-1:0] save_epoch,
    output ppk_save_kind_e                save_kind,
    output logic           [STATUS_W-1:0] save_status,
    output logic           [  MARK_W-1:0] save_next_offset,
    output logic           [   POS_W-1:0] save_last_offset,
    output logic                          save_loss_valid,
    output logic           [   POS_W-1:0] save_loss_offset,
    output logic           [        31:0] save_bytes,
    output logic           [        15:0] save_mismatch,
    output logic                          save_entry,
    output logic                          save_fits,
    input  logic                          save_streaming,

    // Stalls other than payload, for the DMA's pacing
    output logic                dma_pace_hold,

    // Performance
    output logic        switch_valid,
    output logic [15:0] switch_cycles,
    output logic            stall,
    output logic            idle,
    output ppk_lane_state_e state
);

  localparam int unsigned TRACK_JOB_DEPTH = 2;
  localparam int unsigned BANK_LEAD_WORDS = 140;
  localparam int unsigned BANK_WORDS_W = $clog2(BANK_LEAD_WORDS + 1);

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [FLOW_W-1:0]  flow_id;
    logic [SLOT_W-1:0]  slot;
    logic [EPOCH_W-1:0] epoch;
    logic               flow_start;
    logic               flow_end;
    logic [POS_W-1:0]   offset;
    logic [LEN_W-1:0]   length;
  } ppk_lane_job_t;

  typedef struct packed {
    logic [31:0]       bytes;
    logic [MARK_W-1:0] next_offset;
    logic              overlap;
    logic [15:0]       mismatch;
    logic              error;
    logic              budget;
  } ppk_scan_result_t;

  // Queue
  ppk_lane_job_t                         job_in;
  ppk_lane_job_t    [ 1:0]               job_q;
  logic             [ 1:0]               valid_q;
  logic             [ 1:0]               started_q;
  logic             [ 1:0]               scanned_q;
  logic                                  dma_pace_hold_q;
  logic             [ 1:0]               tracked_q;
  logic             [ 1:0]               saving_q;
  logic             [ 1:0][STATUS_W-1:0] track_status_q;
  logic             [ 1:0]               track_fits_q;
  ppk_scan_result_t                      result_in;
  ppk_scan_result_t [ 1:0]               result_q;
  logic                                  alloc_ptr_q;
  logic                                  verify_ptr_q;
  logic                                  retire_ptr_q;
  logic             [ 1:0]               count_q;

  // Banks
  logic             [ 1:0]               bank_valid_q;
  logic             [ 1:0]               bank_filling_q;
  logic             [ 1:0][  SLOT_W-1:0] bank_slot_q;
  logic             [ 1:0][ EPOCH_W-1:0] bank_epoch_q;
  logic             [ 1:0]               assigned_q;
  logic             [ 1:0]               job_bank_q;
  logic                                  fill_valid_q;
  ppk_fill_req_t                         fill_q;
  logic             [ 1:0][BANK_WORDS_W-1:0] bank_words_q;
  logic             [ 1:0]               bank_soon;
  logic             [ 1:0]               ctx_known_q;
  logic             [ 1:0]               ctx_known_now;
  logic                                  start_far;

  logic                                  take;
  logic                                  retire;
  logic                                  start;
  logic                                  assign_valid;
  logic                                  assign_entry;
  logic             [ 1:0]               bank_match;
  logic             [ 1:0]               bank_busy;
  logic                                  match_found;
  logic                                  match_bank;
  logic                                  free_found;
  logic                                  free_bank;

  logic                                  track_push;
  logic                                  track_push_ready;
  ppk_track_job_t                        track_in;

  logic             [ 1:0]               track_sent_q;
  logic                                  track_next_q;
  logic                                  switch_armed_q;
  logic             [15:0]               switch_count_q;

  logic                                  waiting;
  logic             [ 1:0]               save_wait_q;
  ppk_lane_state_e                       state_next;
  logic                                  held_next;
  ppk_lane_state_e                       early_state_q;
  logic                                  held_q;
  logic                                  hold_verifier_q;
  logic                                  hold_tracker_q;
  logic                                  mark_wait_q;
  ppk_lane_state_e                       held_state;
  ppk_lane_state_e                       state_q;

  always_comb begin
    job_in.tag = dispatch_job.tag;
    job_in.flow_id = dispatch_job.flow_id;
    job_in.slot = dispatch_job.slot;
    job_in.epoch = dispatch_job.epoch;
    job_in.flow_start = dispatch_job.flow_start;
    job_in.flow_end = dispatch_job.flow_end;
    job_in.offset = dispatch_job.stream_offset;
    job_in.length = dispatch_job.length;
  end

  // Accept jobs while fewer than two are queued or running
  assign dispatch_ready = (count_q < 2'(LANE_QUEUE));
  assign take = dispatch_valid && dispatch_ready;
  // Free the place once the save has taken the job, a save lasting a context write
  assign retire = save_valid && save_ready;
  assign alloc_valid = take;
  assign alloc_entry = alloc_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
      valid_q <= '0;
      alloc_ptr_q <= 1'b0;
      retire_ptr_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (take) begin
        valid_q[alloc_ptr_q] <= 1'b1;
        job_q[alloc_ptr_q] <= job_in;
        alloc_ptr_q <= !alloc_ptr_q;
      end
      if (retire) begin
        valid_q[retire_ptr_q] <= 1'b0;
        retire_ptr_q <= !retire_ptr_q;
      end
      count_q <= count_q + 2'(take) - 2'(retire);
    end
  end

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      entry_valid[index] = valid_q[index];
      entry_tag[index] = job_q[index].tag;
      entry_slot[index] = job_q[index].slot;
      entry_epoch[index] = job_q[index].epoch;
      entry_offset[index] = job_q[index].offset;
      entry_flow_start[index] = job_q[index].flow_start;
      entry_bank[index] = job_bank_q[index];
      entry_bank_ready[index] = assigned_q[index] && bank_valid_q[job_bank_q[index]];
    end
  end

  // Give the oldest job without a bank one that holds its slot, or fill a free one
  always_comb begin
    assign_valid = 1'b0;
    assign_entry = retire_ptr_q;
    if (valid_q[retire_ptr_q] && !assigned_q[retire_ptr_q]) begin
      assign_valid = 1'b1;
    end else if (valid_q[!retire_ptr_q] && !assigned_q[!retire_ptr_q]) begin
      assign_valid = 1'b1;
      assign_entry = !retire_ptr_q;
    end

    for (int bank = 0; bank < 2; bank++) begin
      bank_match[bank] = (bank_valid_q[bank] || bank_filling_q[bank]) &&
                         (bank_slot_q[bank] == job_q[assign_entry].slot) &&
                         (bank_epoch_q[bank] == job_q[assign_entry].epoch);
      bank_busy[bank] = bank_filling_q[bank] || approx_busy[bank];
      for (int index = 0; index < 2; index++) begin
        if (valid_q[index] && assigned_q[index] && (job_bank_q[index] == bank[0]) &&
            (!started_q[index] || !merge_done[index])) begin
          bank_busy[bank] = 1'b1;
        end
      end
    end

    match_found = (bank_match != '0);
    match_bank  = !bank_match[0];
    free_found  = (bank_busy != 2'b11) && !fill_valid_q;
    if (!bank_busy[0] && !bank_busy[1]) begin
      free_bank = bank_valid_q[0] && !bank_valid_q[1];
    end else begin
      free_bank = bank_busy[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= '0;
      bank_filling_q <= '0;
      bank_slot_q <= '0;
      bank_epoch_q <= '0;
      assigned_q <= '0;
      job_bank_q <= '0;
      fill_valid_q <= 1'b0;
      fill_q <= '0;
    end else begin
      if (take) begin
        assigned_q[alloc_ptr_q] <= 1'b0;
      end
      if (assign_valid && match_found) begin
        assigned_q[assign_entry] <= 1'b1;
        job_bank_q[assign_entry] <= match_bank;
      end else if (assign_valid && free_found) begin
        assigned_q[assign_entry] <= 1'b1;
        job_bank_q[assign_entry] <= free_bank;
        bank_valid_q[free_bank] <= 1'b0;
        bank_filling_q[free_bank] <= 1'b1;
        bank_slot_q[free_bank] <= job_q[assign_entry].slot;
        bank_epoch_q[free_bank] <= job_q[assign_entry].epoch;
        fill_valid_q <= 1'b1;
        fill_q.bank <= free_bank;
        fill_q.slot <= job_q[assign_entry].slot;
      end
      if (fill_valid_q && fill_ready) begin
        fill_valid_q <= 1'b0;
      end
      if (table_wr_valid && table_wr.last && bank_filling_q[table_wr.bank]) begin
        bank_filling_q[table_wr.bank] <= 1'b0;
        bank_valid_q[table_wr.bank]   <= 1'b1;
      end
    end
  end

  assign fill_valid = fill_valid_q;
  assign fill = fill_q;

  // Count a filling bank's words up to the lead. A bank fill writes a word a cycle, so a bank
  // with 140 of its 320 words written is valid within one read latency of 180 cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_words_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (assign_valid && !match_found && free_found && (free_bank == bank[0])) begin
          bank_words_q[bank] <= '0;
        end else if (table_wr_valid && (table_wr.bank == bank[0]) &&
                     (bank_words_q[bank] != BANK_WORDS_W'(BANK_LEAD_WORDS))) begin
          bank_words_q[bank] <= bank_words_q[bank] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_soon[bank] = bank_valid_q[bank] ||
                        (bank_filling_q[bank] &&
                         (bank_words_q[bank] == BANK_WORDS_W'(BANK_LEAD_WORDS)));
    end
  end

  // Note which jobs will not wait for a fill: the context manager says so at its decision, or
  // the job's last context beat is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_known_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (take && (alloc_ptr_q == index[0])) begin
          ctx_known_q[index] <= 1'b0;
        end else if (ctx_known_now[index]) begin
          ctx_known_q[index] <= 1'b1;
        end
      end
    end
  end

  // Find a next job that an idle lane cannot start within one read latency, because its
  // context waits for a fill or its bank is far from filled
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      ctx_known_now[index] = ctx_known_q[index] || ctx_complete[index] ||
                             (ctx_known_valid && (ctx_known_tag == job_q[index].tag));
    end
    start_far = waiting && !perf_running &&
                (!ctx_known_now[start_entry] || !assigned_q[start_entry] ||
                 !bank_soon[job_bank_q[start_entry]]);
  end

  assign banks.valid = bank_valid_q | bank_filling_q;
  assign banks.slot = bank_slot_q;

  // A job that took the place of one still streaming its tracker entries to the save starts
  // after that stream, because the tracker drops the entries of older jobs when it takes one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      save_wait_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (take && (alloc_ptr_q == index[0])) begin
          save_wait_q[index] <= save_streaming;
        end else if (!save_streaming) begin
          save_wait_q[index] <= 1'b0;
        end
      end
    end
  end

  // Start the oldest queued job once its context and bank are in place
  assign start_entry = started_q[retire_ptr_q] ? !retire_ptr_q : retire_ptr_q;
  assign start_valid = valid_q[start_entry] && !started_q[start_entry] &&
                       ctx_ready[start_entry] && entry_bank_ready[start_entry] &&
                       track_push_ready && !save_wait_q[start_entry];
  assign start = start_valid && start_ready;
  assign start_tag = job_q[start_entry].tag;
  assign start_slot = job_q[start_entry].slot;
  assign start_bank = job_bank_q[start_entry];
  assign start_offset = job_q[start_entry].offset;
  assign start_scan_from = ctx_scan_from[start_entry];
  assign start_tail_len = ctx_tail_len[start_entry];

  // Tell the tracker ahead of the job's class beats
  assign track_push = start;
  always_comb begin
    track_in.tag = job_q[start_entry].tag;
    track_in.slot = job_q[start_entry].slot;
    track_in.start_pos = ctx_scan_from[start_entry];
    track_in.start = TRACK_KEEP;
    if (ctx_track_clear[start_entry]) begin
      track_in.start = TRACK_CLEAR;
    end
  end

  ppk_fifo #(
      .WIDTH($bits(ppk_track_job_t)),
      .DEPTH(TRACK_JOB_DEPTH)
  ) u_track_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (track_push),
      .in_ready (track_push_ready),
      .in_data  (track_in),
      .out_valid(track_job_valid),
      .out_ready(track_job_ready),
      .out_data (track_job),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready is enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign track_job_sent = track_job_valid && track_job_ready;

  // Follow the jobs the tracker has taken, which alternate between the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_sent_q <= '0;
      track_next_q <= 1'b0;
    end else begin
      if (take) begin
        track_sent_q[alloc_ptr_q] <= 1'b0;
      end
      if (track_job_sent) begin
        track_sent_q[track_next_q] <= 1'b1;
        track_next_q <= !track_next_q;
      end
    end
  end

  // Let a job's tracker beats go once the job ahead of it is with the tracker
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      entry_track_turn[index] = track_sent_q[index] || (track_next_q == index[0]);
    end
  end

  // Job progress
  always_comb begin
    result_in.bytes = end_bytes;
    result_in.next_offset = end_pos;
    result_in.overlap = end_overlap;
    result_in.mismatch = end_mismatch;
    result_in.error = end_error;
    result_in.budget = end_budget;
  end

  assign verify_entry = verify_ptr_q;
  assign verify_active = valid_q[verify_ptr_q] && started_q[verify_ptr_q] &&
                         !tracked_q[verify_ptr_q];
  assign track_done_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      scanned_q <= '0;
      tracked_q <= '0;
      saving_q <= '0;
      track_status_q <= '0;
      track_fits_q <= '0;
      result_q <= '0;
      verify_ptr_q <= 1'b0;
    end else begin
      if (take) begin
        started_q[alloc_ptr_q] <= 1'b0;
        scanned_q[alloc_ptr_q] <= 1'b0;
        tracked_q[alloc_ptr_q] <= 1'b0;
        saving_q[alloc_ptr_q]  <= 1'b0;
      end
      if (start) begin
        started_q[start_entry] <= 1'b1;
      end
      if (end_valid) begin
        scanned_q[end_entry] <= 1'b1;
        result_q[end_entry]  <= result_in;
      end
      if (track_done_valid) begin
        tracked_q[verify_ptr_q] <= 1'b1;
        track_status_q[verify_ptr_q] <= track_done.status;
        track_fits_q[verify_ptr_q] <= track_done.fits;
        verify_ptr_q <= !verify_ptr_q;
      end
      if (save_valid && save_ready) begin
        saving_q[retire_ptr_q] <= 1'b1;
      end
    end
  end

  // Finish the oldest job once the tracker is done with it
  assign save_entry = retire_ptr_q;
  assign save_valid = valid_q[retire_ptr_q] && scanned_q[retire_ptr_q] &&
                      tracked_q[retire_ptr_q] && !saving_q[retire_ptr_q];
  assign save_tag = job_q[retire_ptr_q].tag;
  assign save_flow_id = job_q[retire_ptr_q].flow_id;
  assign save_slot = job_q[retire_ptr_q].slot;
  assign save_epoch = job_q[retire_ptr_q].epoch;
  assign save_next_offset = result_q[retire_ptr_q].next_offset;
  assign save_last_offset = job_q[retire_ptr_q].offset + POS_W'(job_q[retire_ptr_q].length) - 1'b1;
  assign save_loss_valid = ctx_loss_valid[retire_ptr_q];
  assign save_loss_offset = ctx_loss_offset[retire_ptr_q];
  assign save_bytes = result_q[retire_ptr_q].bytes;
  assign save_mismatch = result_q[retire_ptr_q].mismatch;
  assign save_fits = track_fits_q[retire_ptr_q];

  always_comb begin
    if (ctx_discard[retire_ptr_q]) begin
      save_kind = SAVE_DISCARD;
    end else if (job_q[retire_ptr_q].flow_end) begin
      save_kind = SAVE_DROP;
    end else begin
      save_kind = SAVE_WRITE;
    end
    save_status = ctx_status[retire_ptr_q] | track_status_q[retire_ptr_q];
    save_status[ST_OVERLAP] = result_q[retire_ptr_q].overlap;
    save_status[ST_OVERLAP_MISMATCH] = (result_q[retire_ptr_q].mismatch != '0);
    save_status[ST_DMA_ERROR] = result_q[retire_ptr_q].error;
    save_status[ST_BUDGET] = result_q[retire_ptr_q].budget;
  end

  // Tell the DMA when the lane stalls for another reason than payload. A beat the verifier
  // holds is left out, because the DMA's consumption rule already paces a lane the verifier
  // slows, and holding the last read longer makes the next job's reads wait behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_pace_hold_q <= 1'b0;
    end else begin
      dma_pace_hold_q <= (held_next && !perf_hold_verifier && !perf_hold_history) ||
                         perf_replay ||
                         (waiting && ctx_ready[start_entry] && entry_bank_ready[start_entry] &&
                          !track_push_ready) ||
                         (waiting && !perf_running && payload_waiting &&
                          (!ctx_ready[start_entry] || !entry_bank_ready[start_entry])) ||
                         start_far;
    end
  end

  assign dma_pace_hold = dma_pace_hold_q;

  // Measure a switch whose next job had payload and context waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_armed_q <= 1'b0;
      switch_count_q <= '0;
    end else begin
      if (end_valid) begin
        switch_armed_q <= valid_q[!end_entry] && ctx_ready[!end_entry] &&
                          entry_bank_ready[!end_entry] && payload_waiting;
        switch_count_q <= '0;
      end else if (perf_first_byte) begin
        switch_armed_q <= 1'b0;
      end else if (switch_armed_q && (switch_count_q != '1)) begin
        switch_count_q <= switch_count_q + 1'b1;
      end
    end
  end

  assign switch_valid = perf_first_byte && switch_armed_q;
  assign switch_cycles = switch_count_q;

  // Lane state, in the order of priority of the counters
  assign waiting = valid_q[start_entry] && !started_q[start_entry];

  always_comb begin
    held_next = 1'b0;
    if (perf_scan) begin
      state_next = LANE_SCAN;
    end else if (perf_replay) begin
      state_next = LANE_REPLAY;
    end else if (count_q == '0) begin
      state_next = LANE_IDLE;
    end else if (perf_running && perf_held) begin
      state_next = LANE_VERIFIER;
      held_next  = 1'b1;
    end else if (perf_running) begin
      state_next = LANE_PAYLOAD;
    end else if (waiting && !payload_waiting && !perf_staged) begin
      state_next = LANE_PAYLOAD;
    end else if (waiting && !ctx_ready[start_entry]) begin
      state_next = LANE_CONTEXT;
    end else if (waiting && !entry_bank_ready[start_entry]) begin
      state_next = LANE_BANK;
    end else if (waiting && !track_push_ready) begin
      state_next = LANE_TRACKER;
    end else if (waiting) begin
      state_next = LANE_PAYLOAD;
    end else begin
      state_next = LANE_END;
    end
  end

  // Stage the state and the hold causes to meet the tracker's and verifier's registered ones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_state_q <= LANE_IDLE;
      held_q <= 1'b0;
      hold_verifier_q <= 1'b0;
      hold_tracker_q <= 1'b0;
      mark_wait_q <= 1'b0;
    end else begin
      early_state_q <= state_next;
      held_q <= held_next;
      hold_verifier_q <= perf_hold_verifier || perf_hold_history;
      hold_tracker_q <= perf_hold_tracker;
      mark_wait_q <= perf_mark_wait;
    end
  end

  // Name the unit that holds the beat. A tracker that waits only for the verifier's mark is
  // held by the verifier, and a verifier whose events the tracker refuses is held by the
  // tracker. A beat held only by a table write waits for its bank.
  // A full class FIFO drains through the tracker's own two-entry FIFO, so it shows what the
  // tracker did two cycles before. The mark wait is therefore taken a cycle later than the
  // other causes, or the cycle after a mark arrives, in which the tracker turns to that
  // position's events, would count against the tracker.
  always_comb begin
    if ((hold_verifier_q || (hold_tracker_q && mark_wait_q)) && !perf_event_wait) begin
      held_state = LANE_VERIFIER;
    end else if (hold_verifier_q || hold_tracker_q) begin
      held_state = LANE_TRACKER;
    end else begin
      held_state = LANE_BANK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LANE_IDLE;
    end else if (held_q) begin
      state_q <= held_state;
    end else begin
      state_q <= early_state_q;
    end
  end

  assign state = state_q;

  // Stall and idle
  assign stall = ((valid_q & ~scanned_q) != '0) && (perf_bytes == '0);
  assign idle = (count_q == '0);

endmodule
