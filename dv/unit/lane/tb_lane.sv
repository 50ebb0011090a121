// Lane unit testbench

`timescale 1ns / 1ps

module tb_lane;
  import ppk_pkg::*;

  localparam int JOBS = 68;
  localparam int SPARSE_SLOT = 3;
  localparam int SPARSE_APPROX_SLOT = 4;
  localparam int QUIET_SLOT = 5;
  localparam int FIRST_SPARSE = 50;
  localparam int FIRST_RATE = 62;
  localparam int FLOWS = 5;
  localparam int RANDOM_FLOWS = 4;
  localparam int TOP_FLOW = 4;
  localparam int MAX_LEN = 640;
  localparam int STREAM = 65536;
  localparam int CLEAN_SPAN = 66560;
  localparam int FIRST_RANDOM = 17;
  localparam int AX_LITS = 6;
  localparam int AX_SLOTS = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Set from the first rate job on, declared here because the dispatch task sets it
  logic strict_tracker = 1'b0;
  always #1.39 clk = !clk;

  // Lane ports
  ppk_cfg_t                    cfg;
  logic                        job_valid;
  logic                        job_ready;
  ppk_job_t                    job;
  ppk_lane_banks_t             banks;
  logic                        pay_valid;
  logic                        pay_ready;
  ppk_payload_t                pay;
  logic                        beat_consumed;
  logic                        dma_abort;
  logic                        load_valid;
  logic                        load_ready;
  ppk_ctx_beat_t               load;
  logic                        save_req_valid;
  logic                        save_req_ready;
  ppk_save_req_t               save_req;
  logic                        save_valid;
  logic                        save_ready;
  ppk_ctx_beat_t               save;
  logic                        save_done;
  logic                        fill_valid;
  logic                        fill_ready;
  ppk_fill_req_t               fill;
  logic                        table_valid;
  ppk_table_wr_t               table_wr;
  logic                        cand_valid;
  logic                        cand_ready;
  ppk_cand_t                   cand;
  ppk_watermark_t              mark;
  logic                        hist_valid;
  logic            [     31:0] hist_pos;
  logic            [    511:0] hist_data;
  logic            [    511:0] hist_folded;
  logic            [      6:0] hist_len;
  logic                        hold_valid;
  logic            [     31:0] hold_pos;
  logic                        event_wait;
  logic                        tjob_valid;
  logic                        tjob_ready;
  ppk_track_job_t              tjob;
  logic                        class_valid;
  logic                        class_ready;
  ppk_class_beat_t             class_beat;
  logic                        tctx_valid;
  logic                        tctx_ready;
  ppk_ctx_beat_t               tctx;
  logic                        tsave_req_valid;
  logic                        tsave_req_ready;
  logic            [TAG_W-1:0] tsave_tag;
  logic                        tsave_valid;
  logic                        tsave_ready;
  ppk_ctx_beat_t               tsave;
  logic                        tsave_decided;
  logic                        tdone_valid;
  logic                        tdone_ready;
  ppk_track_done_t             tdone;
  logic                        mark_wait;
  logic                        result_valid;
  logic                        result_ready;
  ppk_lane_done_t              result;
  logic                        switch_valid;
  logic            [     15:0] switch_cycles;
  logic                        stall;
  logic            [      2:0] perf_bytes;
  logic                        idle;
  ppk_lane_state_e             lane_state;
  logic                        saved_valid;
  logic            [TAG_W-1:0] saved_tag;

  ppk_lane #(
      .LANE_INDEX(0)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_all_cfg              (cfg),
      .dispatch_lane_job_valid  (job_valid),
      .lane_dispatch_job_ready  (job_ready),
      .dispatch_all_job         (job),
      .lane_dispatch_banks      (banks),
      .dma_lane_payload_valid   (pay_valid),
      .lane_dma_payload_ready   (pay_ready),
      .dma_lane_payload         (pay),
      .lane_dma_beat_consumed   (beat_consumed),
      .lane_dma_abort           (dma_abort),
      .ctx_lane_load_valid      (load_valid),
      .lane_ctx_load_ready      (load_ready),
      .ctx_lane_load            (load),
      .lane_ctx_save_req_valid  (save_req_valid),
      .ctx_lane_save_req_ready  (save_req_ready),
      .lane_ctx_save_req        (save_req),
      .lane_ctx_save_valid      (save_valid),
      .ctx_lane_save_ready      (save_ready),
      .lane_ctx_save            (save),
      .ctx_lane_save_done       (save_done),
      .ctx_lane_known_valid     (1'b0),
      .ctx_lane_known_tag       ('0),
      .lane_rsm_fill_req_valid  (fill_valid),
      .rsm_lane_fill_req_ready  (fill_ready),
      .lane_rsm_fill_req        (fill),
      .rsm_lane_table_wr_valid  (table_valid),
      .rsm_lane_table_wr        (table_wr),
      .lane_verify_cand_valid   (cand_valid),
      .verify_lane_cand_ready   (cand_ready),
      .lane_verify_cand         (cand),
      .lane_verify_watermark    (mark),
      .verify_lane_hist_valid   (hist_valid),
      .verify_lane_hist_pos     (hist_pos),
      .lane_verify_hist_data    (hist_data),
      .lane_verify_hist_folded  (hist_folded),
      .lane_verify_hist_len     (hist_len),
      .verify_lane_hold_valid   (hold_valid),
      .verify_lane_hold_pos     (hold_pos),
      .verify_lane_event_wait   (event_wait),
      .lane_track_job_valid     (tjob_valid),
      .track_lane_job_ready     (tjob_ready),
      .lane_track_job           (tjob),
      .lane_track_class_valid   (class_valid),
      .track_lane_class_ready   (class_ready),
      .lane_track_class         (class_beat),
      .lane_track_ctx_valid     (tctx_valid),
      .track_lane_ctx_ready     (tctx_ready),
      .lane_track_ctx           (tctx),
      .lane_track_save_req_valid(tsave_req_valid),
      .track_lane_save_req_ready(tsave_req_ready),
      .lane_track_save_tag      (tsave_tag),
      .track_lane_save_valid    (tsave_valid),
      .lane_track_save_ready    (tsave_ready),
      .track_lane_save          (tsave),
      .track_lane_save_count    (8'd0),
      .track_lane_save_decided  (tsave_decided),
      .track_lane_save_dropped  (1'b0),
      .track_lane_done_valid    (tdone_valid),
      .lane_track_done_ready    (tdone_ready),
      .track_lane_done          (tdone),
      .track_lane_mark_wait     (mark_wait),
      .lane_result_done_valid   (result_valid),
      .result_lane_done_ready   (result_ready),
      .lane_result_done         (result),
      .lane_result_saved_valid  (saved_valid),
      .lane_result_saved_tag    (saved_tag),
      .lane_csr_switch_valid    (switch_valid),
      .lane_csr_switch_cycles   (switch_cycles),
      .lane_csr_stall           (stall),
      .lane_csr_bytes           (perf_bytes),
      .lane_csr_idle            (idle),
      .lane_csr_state           (lane_state)
  );

  // Ruleset tables, per slot, built from the table formats
  logic [ 63:0] decode_table            [   SLOTS] [    256];
  logic [127:0] prefilter_table         [   SLOTS] [    256];

  // Approximate literals of the first slots, the sparse slot has none
  int           ax_len                  [   SLOTS] [AX_LITS];
  logic         ax_nocase               [   SLOTS] [AX_LITS];
  logic [  7:0] ax_bytes                [   SLOTS] [AX_LITS] [APPROX_MAX_LEN];

  // Flow reference state
  logic [  7:0] flow_bytes              [   FLOWS] [ STREAM];
  logic         flow_valid              [   FLOWS];
  int           flow_next               [   FLOWS];
  int           flow_restart            [   FLOWS];
  int           flow_slot               [   FLOWS];
  int           flow_epoch              [   FLOWS];
  logic         flow_loss               [   FLOWS];
  int           flow_loss_at            [   FLOWS];
  int           flow_busy               [   FLOWS];
  longint       flow_base               [   FLOWS];

  // Context store of the testbench cache, as saved by the lane
  logic         store_valid             [   FLOWS];
  logic [255:0] store_header            [   FLOWS];
  logic [511:0] store_tail              [   FLOWS];

  // Jobs
  int           job_flow                [    JOBS];
  int           job_slot                [    JOBS];
  int           job_epoch               [    JOBS];
  logic         job_start               [    JOBS];
  logic         job_end                 [    JOBS];
  int           job_offset              [    JOBS];
  int           job_len                 [    JOBS];
  logic [  7:0] job_bytes               [    JOBS] [MAX_LEN];
  int           job_error_at            [    JOBS];
  logic         job_ctx_error           [    JOBS];
  int           job_budget              [    JOBS];
  logic         job_done                [    JOBS];
  int           job_tag_of              [    JOBS];
  int           tag_job                 [JOB_TAGS];

  // Decision of each job, from the specification's flow context rules
  logic         exp_restart             [    JOBS];
  int           exp_scan_from           [    JOBS];
  int           exp_restart_at          [    JOBS];
  int           exp_tail_len            [    JOBS];
  logic [ 15:0] exp_status              [    JOBS];
  int           exp_mismatch            [    JOBS];
  int           exp_end                 [    JOBS];
  logic         exp_end_known           [    JOBS];
  logic         exp_clear               [    JOBS];

  // What the lane sent
  logic [ 15:0] got_pf                  [    JOBS] [MAX_LEN];
  int           got_ob                  [    JOBS] [MAX_LEN];
  logic [ 15:0] got_class               [    JOBS] [MAX_LEN];
  int           got_class_n             [    JOBS] [MAX_LEN];
  logic         got_class_last          [    JOBS];
  int           got_class_end           [    JOBS];
  int           got_tctx                [    JOBS];
  logic         got_tjob                [    JOBS];
  int           got_tjob_pos            [    JOBS];
  int           got_tjob_start          [    JOBS];
  logic [  2:0] got_ax                  [    JOBS] [MAX_LEN] [AX_LITS];
  int           ax_hits = 0;
  int           last_cand_job = -1;
  int           last_cand_pos = 0;
  longint       mark_seen               [    JOBS];
  int           saved_seen              [    JOBS];

  int           errors = 0;
  int           switch_worst = 0;
  int           dispatched = 0;
  int           completed = 0;
  int           cand_count = 0;
  int           hist_checks = 0;
  int           switch_reports = 0;
  int           seed;
  int           timeout_cycles = 400000;

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0t: %s", $time, text);
  endtask

  // Random helpers
  function automatic int pick(input int limit);
    return $urandom % limit;
  endfunction

  // Decoder entry fields
  function automatic logic [7:0] folded_of(input int slot, input logic [7:0] value);
    logic [63:0] entry;
    entry = decode_table[slot][value];
    return entry[23:16];
  endfunction

  // Flow view of a job, as the reference scans it
  logic [ 7:0] view_bytes[STREAM + MAX_LEN];
  logic [15:0] view_fire [         MAX_LEN];
  logic        view_ob   [         MAX_LEN];
  logic [15:0] view_class[         MAX_LEN];

  // Slots with approximate literals: the first three and one with a sparse prefilter
  function automatic logic has_approx(input int slot);
    return (slot < AX_SLOTS) || (slot == SPARSE_APPROX_SLOT);
  endfunction

  // Build a ruleset per slot
  task automatic build_tables();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int value = 0; value < 256; value++) begin
        logic [ 63:0] entry;
        logic [127:0] mask;
        logic [  7:0] fold;
        fold = ((value >= 65) && (value <= 90)) ? 8'(value + 32) : 8'(value);
        entry = '0;
        entry[15:0] = 16'($urandom);
        entry[23:16] = fold;
        entry[24] = (pick(23) == 0) && (slot != SPARSE_SLOT) && (slot != SPARSE_APPROX_SLOT) &&
                    (slot != QUIET_SLOT);
        entry[47:32] = 16'($urandom);
        entry[51:48] = 4'(1 + pick(8));
        decode_table[slot][value] = entry;
        for (int bucket = 0; bucket < 16; bucket++) begin
          mask[8*bucket+:8] = 8'($urandom) & 8'($urandom | (slot == 1 ? 0 : $urandom));
          if ((slot == SPARSE_SLOT) || (slot == SPARSE_APPROX_SLOT))
            mask[8*bucket+:8] = 8'($urandom) | 8'($urandom);
          if (slot == QUIET_SLOT) mask[8*bucket+:8] = 8'hff;
        end
        prefilter_table[slot][value] = mask;
      end
      for (int lit = 0; lit < AX_LITS; lit++) begin
        ax_len[slot][lit] = has_approx(slot) ? 4 + pick(9) : 0;
        ax_nocase[slot][lit] = (pick(3) == 0);
        for (int index = 0; index < APPROX_MAX_LEN; index++) begin
          logic [7:0] value;
          value = 8'($urandom);
          if (ax_nocase[slot][lit] && (value >= 65) && (value <= 90)) value = value + 8'd32;
          ax_bytes[slot][lit][index] = value;
        end
      end
    end
  endtask

  // Approximate table words: the pattern, then its length, case flag and fanout
  function automatic logic [255:0] approx_word(input int slot, input int address);
    logic [255:0] word;
    int lit;
    word = '0;
    lit  = address / 2;
    if ((lit < AX_LITS) && (ax_len[slot][lit] != 0)) begin
      if (address % 2 == 0) begin
        for (int index = 0; index < ax_len[slot][lit]; index++) begin
          word[8*index+:8] = ax_bytes[slot][lit][index];
        end
      end else begin
        word[5:0] = 6'(ax_len[slot][lit] - 1);
        word[6] = ax_nocase[slot][lit];
        word[31:16] = 16'(2000 + 16 * slot + lit);
        word[35:32] = 4'(1 + lit % 8);
      end
    end
    return word;
  endfunction

  // Replayed tail bytes of a job start, as the lane chooses them for the slot
  function automatic int replay_bytes(input int slot);
    int longest;
    longest = 0;
    for (int lit = 0; lit < AX_LITS; lit++) begin
      if (ax_len[slot][lit] > longest) longest = ax_len[slot][lit];
    end
    longest = (longest + 3) / 4 * 4;
    return (longest > 12) ? longest : 12;
  endfunction

  // Edit distance at most one between the view from first to last and an approximate literal
  function automatic logic within_one(input int slot, input int lit, input int first,
                                      input int last);
    int length;
    int pattern_length;
    int text_index;
    int pattern_index;
    int edits;
    logic [7:0] value;
    length = last - first + 1;
    pattern_length = ax_len[slot][lit];
    if ((length < pattern_length - 1) || (length > pattern_length + 1)) return 1'b0;
    text_index = 0;
    pattern_index = 0;
    edits = 0;
    if (length == pattern_length) begin
      for (int index = 0; index < length; index++) begin
        value = view_bytes[first+index];
        if (ax_nocase[slot][lit]) value = folded_of(slot, value);
        if (value != ax_bytes[slot][lit][index]) edits++;
      end
      return edits <= 1;
    end
    while ((text_index < length) && (pattern_index < pattern_length)) begin
      value = view_bytes[first+text_index];
      if (ax_nocase[slot][lit]) value = folded_of(slot, value);
      if (value == ax_bytes[slot][lit][pattern_index]) begin
        text_index++;
        pattern_index++;
      end else begin
        edits++;
        if (length > pattern_length) text_index++;
        else pattern_index++;
      end
    end
    edits += (length - text_index) + (pattern_length - pattern_index);
    return edits <= 1;
  endfunction

  // Reference prefilter over a flow view, returns the fire mask at each position
  task automatic run_model(input int j, input int restart_at, input int scan_from, input int stop);
    logic [7:0] state[16];
    logic [7:0] previous;
    int slot;
    slot = job_slot[j];
    for (int bucket = 0; bucket < 16; bucket++) state[bucket] = 8'h00;
    previous = 8'd0;
    for (int p = restart_at; p < stop; p++) begin
      logic [  7:0] value;
      logic [  7:0] fold;
      logic [  7:0] index;
      logic [127:0] mask;
      logic [ 15:0] fire;
      logic [ 63:0] entry;
      value = view_bytes[p];
      fold  = folded_of(slot, value);
      index = fold ^ {previous[4:0], previous[7:5]};
      mask  = prefilter_table[slot][index];
      fire  = '0;
      for (int bucket = 0; bucket < 16; bucket++) begin
        state[bucket] = {state[bucket][6:0], 1'b0} | mask[8*bucket+:8];
        fire[bucket]  = !state[bucket][7];
      end
      previous = fold;
      if (p >= scan_from) begin
        entry = decode_table[slot][value];
        view_fire[p-scan_from] = fire;
        view_ob[p-scan_from] = entry[24];
        view_class[p-scan_from] = entry[15:0];
      end
    end
  endtask

  // Decide how job j continues its flow, as the context rules say
  task automatic decide(input int j);
    int f;
    logic [15:0] status;
    logic continuing;
    logic gap;
    f = job_flow[j];
    continuing = flow_valid[f] && !job_start[j] && !job_ctx_error[j];
    gap = continuing && (job_offset[j] > flow_next[f]);
    status = '0;
    status[ST_GAP] = gap;
    status[ST_CTX_ERROR] = job_ctx_error[j];
    status[ST_STATE_RESET] = continuing && ((flow_slot[f] != job_slot[j]) ||
                                                (flow_epoch[f] != job_epoch[j]));
    status[ST_STATE_LOSS] = continuing && !gap && flow_loss[f] &&
                                (longint'(job_offset[j]) < longint'(flow_loss_at[f]) + CLEAN_SPAN);
    exp_restart[j] = !continuing || gap;
    exp_clear[j] = exp_restart[j] || status[ST_STATE_RESET];
    exp_scan_from[j] = exp_restart[j] ? job_offset[j] : flow_next[f];
    exp_restart_at[j] = exp_restart[j] ? job_offset[j] : flow_restart[f];
    exp_tail_len[j] = exp_restart[j] ? 0 :
        ((flow_next[f] - flow_restart[f]) > 64 ? 64 : (flow_next[f] - flow_restart[f]));
    exp_mismatch[j] = 0;
    if (!exp_restart[j] && (job_offset[j] < flow_next[f])) begin
      status[ST_OVERLAP] = 1'b1;
      for (int i = 0; i < job_len[j]; i++) begin
        int p;
        p = job_offset[j] + i;
        if ((p < flow_next[f]) && (p >= flow_next[f] - exp_tail_len[j]) &&
            (job_bytes[j][i] != flow_bytes[f][p])) begin
          exp_mismatch[j]++;
        end
      end
      status[ST_OVERLAP_MISMATCH] = (exp_mismatch[j] != 0);
    end
    exp_end_known[j] = (job_budget[j] == 0);
    if (job_error_at[j] >= 0) begin
      status[ST_DMA_ERROR] = 1'b1;
      exp_end[j] = job_offset[j] + job_error_at[j];
    end else begin
      exp_end[j] = job_offset[j] + job_len[j];
    end
    if (exp_end[j] < exp_scan_from[j]) exp_end[j] = exp_scan_from[j];
    exp_status[j] = status;
  endtask

  // Check a finished job against the reference
  task automatic check_job(input int j, input ppk_lane_done_t done);
    int f;
    int stop;
    int scanned;
    logic [15:0] status;
    f = job_flow[j];
    status = exp_status[j];
    stop = exp_end[j];
    if (!exp_end_known[j]) begin
      stop = exp_scan_from[j] + int'(done.bytes_scanned);
      status[ST_BUDGET] = done.status[ST_BUDGET];
      if ((stop < exp_end[j]) && !done.status[ST_BUDGET])
        fail($sformatf("job %0d short without BUDGET", j));
      if (stop > exp_end[j]) fail($sformatf("job %0d scanned past its end", j));
    end
    scanned = stop - exp_scan_from[j];
    if (done.status != status) begin
      fail($sformatf("job %0d status %h, expected %h", j, done.status, status));
    end
    if (done.bytes_scanned != 32'(scanned)) begin
      fail($sformatf("job %0d scanned %0d, expected %0d", j, done.bytes_scanned, scanned));
    end
    if (done.overlap_mismatch != 16'(exp_mismatch[j])) begin
      fail($sformatf("job %0d mismatch %0d, expected %0d", j, done.overlap_mismatch, exp_mismatch[j]
           ));
    end

    // Rebuild the flow view and run the prefilter over it
    for (int p = exp_restart_at[j]; p < exp_scan_from[j]; p++) view_bytes[p] = flow_bytes[f][p];
    for (int p = exp_scan_from[j]; p < stop; p++) view_bytes[p] = job_bytes[j][p-job_offset[j]];
    run_model(j, exp_restart_at[j], exp_scan_from[j], stop);
    for (int i = 0; i < scanned; i++) begin
      if (got_pf[j][i] != view_fire[i]) begin
        fail($sformatf(
             "job %0d pos %0d buckets %h, expected %h",
             j,
             exp_scan_from[j] + i,
             got_pf[j][i],
             view_fire[i]
             ));
      end
      if (got_ob[j][i] != int'(view_ob[i])) begin
        fail($sformatf(
             "job %0d pos %0d one-byte items %0d, expected %0d",
             j,
             exp_scan_from[j] + i,
             got_ob[j][i],
             view_ob[i]
             ));
      end
      if ((got_class_n[j][i] != 1) || (got_class[j][i] != view_class[i])) begin
        fail($sformatf(
             "job %0d pos %0d class %h seen %0d times, expected %h",
             j,
             exp_scan_from[j] + i,
             got_class[j][i],
             got_class_n[j][i],
             view_class[i]
             ));
      end
    end
    if (!got_class_last[j]) fail($sformatf("job %0d without a last class beat", j));
    if (!got_tjob[j] || (got_tjob_pos[j] != exp_scan_from[j]) ||
        (got_tjob_start[j] != int'(exp_clear[j]))) begin
      fail($sformatf(
           "job %0d tracker job start_pos %0d clear %0d, expected %0d %0d",
           j,
           got_tjob_pos[j],
           got_tjob_start[j],
           exp_scan_from[j],
           exp_clear[j]
           ));
    end

    // Compare approximate hits with every edit-distance-one match inside the replayed history
    begin
      int slot;
      int first_ok;
      int replayed;
      slot = job_slot[j];
      replayed = (exp_tail_len[j] > replay_bytes(slot)) ? replay_bytes(slot) : exp_tail_len[j];
      first_ok = exp_scan_from[j] - replayed;
      for (int i = 0; i < scanned; i++) begin
        for (int lit = 0; lit < AX_LITS; lit++) begin
          logic [2:0] mask;
          mask = '0;
          if (ax_len[slot][lit] != 0) begin
            for (int delta = -1; delta <= 1; delta++) begin
              int first;
              first = exp_scan_from[j] + i - (ax_len[slot][lit] + delta) + 1;
              if ((first >= first_ok) && within_one(slot, lit, first, exp_scan_from[j] + i)) begin
                mask[delta+1] = 1'b1;
              end
            end
          end
          if (got_ax[j][i][lit] != mask) begin
            fail($sformatf("job %0d pos %0d literal %0d approximate mask %b, expected %b", j,
                           exp_scan_from[j] + i, lit, got_ax[j][i][lit], mask));
          end
        end
      end
    end

    // Commit the job to the flow unless its context was not saved
    if (!job_ctx_error[j]) begin
      for (int p = exp_scan_from[j]; p < stop; p++)
      flow_bytes[f][p] = job_bytes[j][p-job_offset[j]];
      flow_valid[f] = !job_end[j];
      flow_restart[f] = exp_restart_at[j];
      flow_next[f] = stop;
      flow_slot[f] = job_slot[j];
      flow_epoch[f] = job_epoch[j];
      if (exp_restart[j]) flow_loss[f] = 1'b0;
      if (done.status[ST_DMA_ERROR] || done.status[ST_BUDGET]) begin
        flow_loss[f] = 1'b1;
        flow_loss_at[f] = job_offset[j] + job_len[j] - 1;
      end
    end
  endtask

  // Place a random job against its flow: continuing, overlapping or past a gap
  task automatic place_job(input int j);
    int f;
    int roll;
    f = job_flow[j];
    roll = pick(10);
    if (!flow_valid[f] || job_start[j]) begin
      job_offset[j] = flow_next[f] + pick(300);
    end else if (roll < 6) begin
      job_offset[j] = flow_next[f];
    end else if (roll < 9) begin
      job_offset[j] = flow_next[f] - pick(90);
      if (job_offset[j] < flow_restart[f]) job_offset[j] = flow_restart[f];
      for (int i = 0; i < job_len[j]; i++) begin
        if (job_offset[j] + i < flow_next[f]) job_bytes[j][i] = flow_bytes[f][job_offset[j]+i];
      end
      if (pick(2) == 0) job_bytes[j][0] = ~job_bytes[j][0];
    end else begin
      job_offset[j] = flow_next[f] + 1 + pick(50);
    end
  endtask

  // Dispatcher
  int disp_list[JOBS];

  task automatic dispatch_all();
    for (int j = 0; j < JOBS; j++) begin
      int f;
      f = job_flow[j];
      while (flow_busy[f] != 0) @(posedge clk);
      // The budget register is global, so a job with a budget runs alone
      if (job_budget[j] != 0) begin
        while (completed != dispatched) @(posedge clk);
      end
      if (j == FIRST_RATE) begin
        while (completed != dispatched) @(posedge clk);
        strict_tracker = 1'b1;
      end
      while (!job_ready) @(posedge clk);
      flow_busy[f] = 1;
      if (j >= FIRST_RATE) job_offset[j] = flow_next[f];
      else if (j >= FIRST_RANDOM) place_job(j);
      decide(j);
      job_tag_of[j] = j % JOB_TAGS;
      tag_job[j%JOB_TAGS] = j;
      if (job_budget[j] != 0) cfg.cycle_budget <= 32'(job_budget[j]);
      job <= '0;
      job.tag <= TAG_W'(j % JOB_TAGS);
      job.flow_id <= FLOW_W'(f);
      job.slot <= SLOT_W'(job_slot[j]);
      job.epoch <= EPOCH_W'(job_epoch[j]);
      job.flow_start <= job_start[j];
      job.flow_end <= job_end[j];
      job.stream_offset <= 32'(flow_base[f] + job_offset[j]);
      job.length <= LEN_W'(job_len[j]);
      job_valid <= 1'b1;
      @(posedge clk);
      job_valid <= 1'b0;
      @(posedge clk);
      disp_list[dispatched] = j;
      dispatched++;
      if (job_budget[j] != 0) begin
        while (!job_done[j]) @(posedge clk);
        cfg.cycle_budget <= '0;
      end
      repeat (pick(4)) @(posedge clk);
    end
  endtask

  // Context and payload senders, each in dispatch order
  initial begin
    int next_job;
    next_job = 0;
    forever begin
      @(posedge clk);
      if (next_job < dispatched) begin
        send_context(disp_list[next_job]);
        next_job++;
      end
    end
  end

  initial begin
    int next_job;
    next_job = 0;
    forever begin
      @(posedge clk);
      if (next_job < dispatched) begin
        send_payload(disp_list[next_job]);
        next_job++;
      end
    end
  end

  // Context manager: load
  int ctx_beats_sent[JOBS];

  task automatic send_context(input int j);
    int f;
    int beats;
    f = job_flow[j];
    repeat (3 + pick(40)) @(posedge clk);
    beats = (store_valid[f] && !job_start[j] && !job_ctx_error[j]) ? 7 : 1;
    ctx_beats_sent[j] = beats;
    for (int index = 0; index < beats; index++) begin
      ppk_ctx_beat_t beat;
      beat = '0;
      beat.tag = TAG_W'(job_tag_of[j]);
      beat.index = CTX_BEAT_W'(index);
      beat.last = (index == beats - 1);
      beat.error = job_ctx_error[j];
      if (index == 0) begin
        beat.data = (beats == 1) ? 256'(0) : store_header[f];
      end else if (index == 1) begin
        beat.data = store_tail[f][255:0];
      end else if (index == 2) begin
        beat.data = store_tail[f][511:256];
      end else begin
        beat.data = {8{32'(index)}};
      end
      load <= beat;
      load_valid <= 1'b1;
      @(posedge clk);
      while (!load_ready) @(posedge clk);
    end
    load_valid <= 1'b0;
  endtask

  // DMA: beats of 32-byte aligned chunks over one to four segments
  int outstanding = 0;
  logic [255:0] beat_data;
  logic [255:0] table_data;
  logic abort_seen = 1'b0;
  int dma_job = -1;

  task automatic send_payload(input int j);
    int segments;
    int cut[5];
    int sent;
    int limit;
    // Keep the loop locals at task level, because Icarus 13 re-runs the rest of the task after a
    // break out of a loop body that declares its own variables.
    int address;
    int index;
    int first;
    int count;
    ppk_payload_t beat;

    dma_job = j;
    abort_seen = 1'b0;
    segments = 1 + pick(4);
    cut[0] = 0;
    cut[segments] = job_len[j];
    for (int s = 1; s < segments; s++) cut[s] = cut[s-1] + pick(job_len[j] - cut[s-1] + 1);
    sent  = 0;
    limit = (job_error_at[j] >= 0) ? job_error_at[j] : job_len[j];
    for (int s = 0; s < segments; s++) begin
      address = pick(4096);
      index   = cut[s];
      while ((index < cut[s+1]) && !abort_seen) begin
        first = (address + index - cut[s]) % 32;
        count = 32 - first;
        if (count > cut[s+1] - index) count = cut[s+1] - index;
        if (index + count > limit) count = limit - index;
        if (count <= 0) break;
        beat = '0;
        beat.tag = TAG_W'(job_tag_of[j]);
        beat.first = 5'(first);
        beat.count = 6'(count);
        beat_data = '0;
        for (int b = 0; b < count; b++) beat_data[8*(first+b)+:8] = job_bytes[j][index+b];
        beat.data = beat_data;
        beat.last = (index + count == job_len[j]) && (job_error_at[j] < 0);
        while ((outstanding >= 24) || (pick(
            3
        ) == 0)) begin
          pay_valid <= 1'b0;
          @(posedge clk);
        end
        if (abort_seen) break;
        pay <= beat;
        pay_valid <= 1'b1;
        outstanding++;
        @(posedge clk);
        index += count;
        sent += count;
      end
      if (sent >= limit) break;
    end
    if (abort_seen || (job_error_at[j] >= 0) || (job_len[j] == 0)) begin
      while (outstanding >= 24) begin
        pay_valid <= 1'b0;
        @(posedge clk);
      end
      beat = '0;
      beat.tag = TAG_W'(job_tag_of[j]);
      beat.last = 1'b1;
      beat.error = !abort_seen;
      pay <= beat;
      pay_valid <= 1'b1;
      outstanding++;
      @(posedge clk);
    end
    pay_valid <= 1'b0;
    dma_job = -1;
  endtask

  always @(posedge clk) begin
    if (beat_consumed) outstanding--;
    if (dma_abort) begin
      abort_seen = 1'b1;
      if (dma_job < 0) fail("abort with no job being sent");
    end
  end

  // Ruleset manager: bank fills
  initial begin
    fill_ready = 1'b0;
    table_valid = 1'b0;
    table_wr = '0;
    forever begin
      @(posedge clk);
      if (fill_valid && rst_n) begin
        int   slot;
        logic bank;
        repeat (pick(5)) @(posedge clk);
        fill_ready <= 1'b1;
        slot = int'(fill.slot);
        bank = fill.bank;
        @(posedge clk);
        fill_ready <= 1'b0;
        for (int beat = 0; beat < 320; beat++) begin
          ppk_table_wr_t wr;
          wr = '0;
          wr.bank = bank;
          wr.last = (beat == 319);
          if (beat < 64) begin
            wr.table_id = TABLE_DECODE;
            wr.addr = 8'(beat);
            for (int e = 0; e < 4; e++) table_data[64*e+:64] = decode_table[slot][4*beat+e];
          end else if (beat < 192) begin
            wr.table_id = TABLE_PREFILTER;
            wr.addr = 8'(beat - 64);
            for (int e = 0; e < 2; e++)
            table_data[128*e+:128] = prefilter_table[slot][2*(beat-64)+e];
          end else begin
            wr.table_id = TABLE_APPROX;
            wr.addr = 8'(beat - 192);
            table_data = approx_word(slot, beat - 192);
          end
          wr.data = table_data;
          table_wr <= wr;
          table_valid <= 1'b1;
          @(posedge clk);
        end
        table_valid <= 1'b0;
      end
    end
  end

  // Check the slots the lane reports for its table banks
  // Copy the bank fields to plain arrays first, because Icarus takes no variable index into a
  // packed struct member.
  int          filled_slot[2];
  logic        bank_valid[2];
  logic [SLOT_W-1:0] bank_slot[2];
  assign bank_valid[0] = banks.valid[0];
  assign bank_valid[1] = banks.valid[1];
  assign bank_slot[0]  = banks.slot[0];
  assign bank_slot[1]  = banks.slot[1];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        int expected;
        expected = (fill_valid && (int'(fill.bank) == bank)) ? int'(fill.slot) : filled_slot[bank];
        if (bank_valid[bank] && (int'(bank_slot[bank]) != expected)) begin
          fail($sformatf("bank %0d reports slot %0d, filled with slot %0d", bank,
                         bank_slot[bank], expected));
        end
      end
      if (fill_valid) filled_slot[int'(fill.bank)] = int'(fill.slot);
    end
  end

  // Verifier: takes candidates, reads history behind them and holds it
  int   vq_pos   [$];
  int   vq_job   [$];
  int   read_job [2];
  int   read_pos [2];
  logic read_live[2];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_valid && cand_ready) begin
        int j;
        int i;
        int p;
        j = tag_job[cand.tag];
        p = int'(longint'(cand.pos) - flow_base[job_flow[j]]);
        i = p - exp_scan_from[j];
        cand_count++;
        if ((i < 0) || (i >= MAX_LEN)) begin
          fail($sformatf("candidate of job %0d at %0d out of range", j, cand.pos));
        end else if (cand.kind == CAND_PREFILTER) begin
          if ((got_pf[j][i] != '0) || (cand.buckets == '0)) fail("bad prefilter item");
          got_pf[j][i] = cand.buckets;
        end else if (cand.kind == CAND_APPROX) begin
          int slot;
          int lit;
          slot = job_slot[j];
          lit  = int'(cand.fanout_rec) - 2000 - 16 * slot;
          ax_hits++;
          if ((lit < 0) || (lit >= AX_LITS) || (ax_len[slot][lit] == 0)) begin
            fail($sformatf("approximate hit of job %0d at %0d with record %0d", j, cand.pos,
                           cand.fanout_rec));
          end else begin
            if ((got_ax[j][i][lit] != '0) || (cand.len_mask == '0)) fail("repeated approximate hit");
            got_ax[j][i][lit] = cand.len_mask;
            if ((cand.lit_len != 7'(ax_len[slot][lit])) || (cand.fanout_cnt != 4'(1 + lit % 8)))
              fail($sformatf("approximate hit of job %0d at %0d has wrong fields", j, cand.pos));
          end
        end else if (cand.kind == CAND_ONE_BYTE) begin
          logic [63:0] entry;
          entry = decode_table[job_slot[j]][job_bytes[j][p-job_offset[j]]];
          got_ob[j][i]++;
          if ((cand.fanout_rec != entry[47:32]) || (cand.fanout_cnt != entry[51:48]) ||
              (cand.lit_len != 7'd1) || (cand.len_mask != 3'b010)) begin
            fail($sformatf("one-byte item of job %0d at %0d has wrong fields", j, cand.pos));
          end
        end
        if (cand.tag != mark.tag) fail("candidate of a job other than the watermark's");
        // Items of one job leave in position order, approximate hits included
        if ((j == last_cand_job) && (p < last_cand_pos)) begin
          fail($sformatf("candidate at %0d after one at %0d, kind %0d", cand.pos, last_cand_pos,
                         cand.kind));
        end
        last_cand_job = j;
        last_cand_pos = p;
        // The watermark promised that no item of the job comes below it
        if (longint'(cand.pos) < mark_seen[j]) begin
          fail($sformatf("candidate of job %0d at %0d below its earlier watermark %0d", j,
                         cand.pos, mark_seen[j]));
        end
        vq_pos.push_back(p);
        vq_job.push_back(j);
      end

      // Compare the read issued two edges ago
      if (read_live[1]) begin
        int j;
        int f;
        int p;
        // Declare the byte loop locals here, out of the loop body that breaks (Icarus 13)
        int q;
        logic [7:0] raw;
        j = read_job[1];
        f = job_flow[j];
        p = read_pos[1];
        hist_checks++;
        begin
          int valid;
          valid = (p < exp_restart_at[j]) ? 0 : ((p - exp_restart_at[j] + 1 > 64) ? 64 :
                                                 p - exp_restart_at[j] + 1);
          if (int'(hist_len) != valid) begin
            fail($sformatf("history of job %0d at %0d has %0d valid bytes, expected %0d", j, p,
                           hist_len, valid));
          end
        end
        for (int k = 0; k < 64; k++) begin
          q = p - 63 + k;
          if (q < exp_restart_at[j]) raw = 8'd0;
          else if (q < exp_scan_from[j]) raw = flow_bytes[f][q];
          else raw = job_bytes[j][q-job_offset[j]];
          if (hist_data[8*k+:8] != raw) begin
            fail($sformatf(
                 "history of job %0d at %0d byte %0d is %h, expected %h",
                 j,
                 p,
                 k,
                 hist_data[8*k+:8],
                 raw
                 ));
            break;
          end
          if ((q >= exp_restart_at[j]) && (hist_folded[8*k+:8] != folded_of(
                  job_slot[j], raw
              ))) begin
            fail($sformatf("folded history of job %0d at %0d byte %0d wrong", j, p, k));
            break;
          end
        end
      end
      read_live[1] <= read_live[0];
      read_job[1]  <= read_job[0];
      read_pos[1]  <= read_pos[0];

      // Read the oldest candidate now and then
      hist_valid   <= 1'b0;
      read_live[0] <= 1'b0;
      if ((vq_pos.size() != 0) && (pick(8) != 0)) begin
        hist_valid <= 1'b1;
        hist_pos <= 32'(flow_base[job_flow[vq_job[0]]] + vq_pos[0]);
        read_live[0] <= 1'b1;
        read_job[0] <= vq_job[0];
        read_pos[0] <= vq_pos[0];
        void'(vq_pos.pop_front());
        void'(vq_job.pop_front());
      end
      if (cand_valid && (cand.tag == mark.tag) && (cand.pos < mark.pos)) begin
        fail($sformatf("candidate at %0d held below the watermark %0d", cand.pos, mark.pos));
      end
      if (longint'(mark.pos) > mark_seen[tag_job[mark.tag]]) begin
        mark_seen[tag_job[mark.tag]] = longint'(mark.pos);
      end
      hold_valid <= (vq_pos.size() != 0);
      hold_pos   <= (vq_pos.size() != 0) ? 32'(flow_base[job_flow[vq_job[0]]] + vq_pos[0]) :
                                           32'd0;
      cand_ready <= (pick(8) != 0);
      event_wait <= !strict_tracker && (pick(8) == 0);
    end
  end

  // Tracker: job, class beats, context beats, done and save
  logic [3:0]       class_valid_bits;
  logic [3:0][15:0] class_bits;

  assign class_valid_bits = class_beat.valid;
  assign class_bits = class_beat.classes;

  int track_order[$];
  int track_wait = 0;

  // For the rate jobs the tracker keeps the real one's latencies: a two-beat class FIFO, the
  // mark latched a cycle after the lane sends it, a beat taken once the mark has passed it, and
  // the next job taken only after the last one is done
  // Beats kept as plain vectors, since Icarus has no queue of structs
  logic [$bits(ppk_class_beat_t)-1:0] strict_fifo[$];
  ppk_watermark_t  strict_mark;
  logic            strict_popped;
  int tsave_job = -1;
  int last_tjob = -1;
  int held_starts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      tdone_valid <= 1'b0;
      if (dut.u_ctrl.save_wait_q != '0) held_starts++;
      if (tjob_valid && tjob_ready) begin
        int j;
        j = tag_job[tjob.tag];
        // Taking a job drops the entries of every job but it and the one before it
        if ((tsave_job >= 0) && (tsave_job != last_tjob) && (tsave_job != j)) begin
          fail($sformatf("tracker takes job %0d while job %0d still saves its entries", j,
                         tsave_job));
        end
        got_tjob[j] = 1'b1;
        got_tjob_pos[j] = int'(longint'(tjob.start_pos) - flow_base[job_flow[j]]);
        got_tjob_start[j] = int'(tjob.start == TRACK_CLEAR);
        track_order.push_back(j);
        last_tjob = j;
      end
      // Apply the head beat once the latched mark has passed its bytes
      strict_popped = 1'b0;
      if (strict_fifo.size() != 0) begin
        ppk_class_beat_t head;
        head = ppk_class_beat_t'(strict_fifo[0]);
        if ((strict_mark.tag == head.tag) &&
            (longint'(strict_mark.pos) >= longint'(head.pos) + $countones(head.valid))) begin
          void'(strict_fifo.pop_front());
          strict_popped = 1'b1;
        end
      end
      strict_mark <= mark;

      if (class_valid && class_ready) begin
        int j;
        j = tag_job[class_beat.tag];
        if (strict_tracker) strict_fifo.push_back($bits(ppk_class_beat_t)'(class_beat));
        if (!got_tjob[j]) fail($sformatf("class beat of job %0d before its job", j));
        for (int b = 0; b < 4; b++) begin
          if (class_valid_bits[b]) begin
            int i;
            i = int'(longint'(class_beat.pos) - flow_base[job_flow[j]]) + b - exp_scan_from[j];
            if ((i < 0) || (i >= MAX_LEN)) begin
              fail($sformatf("class position %0d of job %0d out of range", class_beat.pos + b, j));
            end else begin
              got_class[j][i] = class_bits[b];
              got_class_n[j][i]++;
            end
          end
        end
        if (class_beat.last) begin
          got_class_last[j] = 1'b1;
          got_class_end[j]  = int'(longint'(class_beat.pos) - flow_base[job_flow[j]]) +
                              $countones(class_beat.valid);
        end
      end
      if (tctx_valid && tctx_ready) got_tctx[tag_job[tctx.tag]]++;

      // Finish the oldest job once its classes and every candidate are in
      if (track_order.size() != 0) begin
        int j;
        j = track_order[0];
        if (got_class_last[j] && (mark.tag == TAG_W'(job_tag_of[j])) &&
            (longint'(mark.pos) - flow_base[job_flow[j]] >= longint'(got_class_end[j])) &&
            (vq_pos.size() == 0) && !read_live[0] &&
            !read_live[1] && (strict_fifo.size() == 0)) begin
          track_wait++;
          if (track_wait > 3) begin
            tdone_valid <= 1'b1;
            tdone.tag <= TAG_W'(job_tag_of[j]);
            tdone.status <= '0;
            tdone.fits <= (pick(2) == 0);
            void'(track_order.pop_front());
            track_wait = 0;
          end
        end
      end
      if (strict_tracker) begin
        tjob_ready  <= (track_order.size() == 0);
        class_ready <= (strict_fifo.size() < 2);
        // Report a wait for the mark as the tracker does, kept through a cycle that takes a beat
        if (!strict_popped) mark_wait <= (strict_fifo.size() != 0);
      end else begin
        tjob_ready  <= (pick(3) != 0);
        class_ready <= (pick(5) != 0);
        mark_wait   <= (pick(2) != 0);
      end
      tctx_ready  <= (pick(2) != 0);
    end
  end

  initial begin
    tsave_req_ready = 1'b0;
    tsave_valid = 1'b0;
    tsave_decided = 1'b0;
    tsave = '0;
    forever begin
      @(posedge clk);
      tsave_req_ready <= 1'b1;
      if (tsave_req_valid && tsave_req_ready) begin
        logic [TAG_W-1:0] tag;
        tag = tsave_tag;
        tsave_req_ready <= 1'b0;
        tsave_job = tag_job[tag];
        // Now and then the entries wait, as for a write-back still reading the flow's context
        if (pick(3) == 0) repeat (30 + pick(60)) @(posedge clk);
        tsave_decided <= 1'b1;
        for (int index = CTX_FAIL_BEAT; index < CTX_ENTRY_BEAT; index++) begin
          tsave.tag   <= tag;
          tsave.index <= CTX_BEAT_W'(index);
          tsave.data  <= {8{32'(100 + index)}};
          tsave.last  <= (index == CTX_ENTRY_BEAT - 1);
          tsave.error <= 1'b0;
          tsave_valid <= 1'b1;
          @(posedge clk);
          while (!tsave_ready) @(posedge clk);
        end
        tsave_valid <= 1'b0;
        tsave_decided <= 1'b0;
        tsave_job = -1;
      end
    end
  end

  // Context manager: save
  initial begin
    save_req_ready = 1'b0;
    save_ready = 1'b0;
    save_done = 1'b0;
    forever begin
      @(posedge clk);
      save_req_ready <= (pick(2) == 0);
      save_done <= 1'b0;
      if (save_req_valid && save_req_ready) begin
        int j;
        int f;
        int beats;
        logic [255:0] header;
        logic [511:0] tail;
        ppk_ctx_hdr_t field;
        j = tag_job[save_req.tag];
        f = job_flow[j];
        save_req_ready <= 1'b0;
        if (int'(save_req.flow_id) != f) fail("save for the wrong flow");
        if (job_ctx_error[j] && (save_req.kind != SAVE_DISCARD))
          fail("context error not discarded");
        if (!job_ctx_error[j] && job_end[j] && (save_req.kind != SAVE_DROP))
          fail("flow end not dropped");
        if (!job_ctx_error[j] && !job_end[j] && (save_req.kind != SAVE_WRITE))
          fail("save not written");
        if (save_req.kind == SAVE_WRITE) begin
          beats = 0;
          save_ready <= 1'b1;
          do begin
            @(posedge clk);
            save_ready <= (pick(3) != 0);
            if (save_valid && save_ready) begin
              beats++;
              if (save.tag != TAG_W'(job_tag_of[j])) fail("save beat with the wrong tag");
              if (save.index == 1) tail[255:0] = save.data;
              if (save.index == 2) tail[511:256] = save.data;
              if (save.index == 0) header = save.data;
              if (save.last && (save.index != 0)) fail("save does not end with the header");
            end
          end while (!(save_valid && save_ready && save.last));
          save_ready <= 1'b0;
          if (beats != 7) fail($sformatf("save of job %0d had %0d beats", j, beats));
          store_valid[f] = 1'b1;
          store_header[f] = header;
          store_tail[f] = tail;
          field = header;
          if ((field.slot != SLOT_W'(job_slot[j])) || (field.epoch != EPOCH_W'(job_epoch[j])) ||
              !field.valid || (field.flow_id != 32'(f)) || (field.generation != cfg.generation)) begin
            fail($sformatf("saved header of job %0d has wrong fields", j));
          end
        end else if (save_req.kind == SAVE_DROP) begin
          store_valid[f] = 1'b0;
        end
        repeat (1 + pick(6)) @(posedge clk);
        save_done <= 1'b1;
      end
    end
  end

  // Result writer: a job is complete once its result is in and its save taken, in either order
  logic got_result[JOBS];
  int   result_hold = 0;
  int   ahead_reports = 0;
  int   ahead_waits = 0;

  task automatic finish_job(input int j);
    int f;
    f = job_flow[j];
    if (!job_ctx_error[j] && !job_end[j]) begin
      ppk_ctx_hdr_t field;
      field = store_header[f];
      if (longint'({field.next_offset_top, field.next_offset}) != flow_base[f] + flow_next[f]) begin
        fail($sformatf("saved next offset %0d, expected %0d",
                       {field.next_offset_top, field.next_offset}, flow_base[f] + flow_next[f]));
      end
      if (int'(field.tail_len) != ((flow_next[f] - flow_restart[f]) > 64 ? 64 :
                                   flow_next[f] - flow_restart[f])) begin
        fail($sformatf("saved tail length %0d wrong for job %0d", field.tail_len, j));
      end
      for (int k = 0; k < int'(field.tail_len); k++) begin
        if (store_tail[f][8*(63-k)+:8] != flow_bytes[f][flow_next[f]-1-k]) begin
          fail($sformatf("saved tail byte %0d of job %0d wrong", k, j));
          break;
        end
      end
      if (field.loss_valid != flow_loss[f]) fail($sformatf("saved loss flag of job %0d wrong", j));
    end
    if (got_tctx[j] != ((ctx_beats_sent[j] > 3) ? ctx_beats_sent[j] - 3 : 0)) begin
      fail($sformatf("job %0d forwarded %0d context beats", j, got_tctx[j]));
    end
    job_done[j]  = 1'b1;
    flow_busy[f] = 0;
    completed++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (saved_valid != save_done) fail("saved pulse apart from the context save's done");
      if (saved_valid) begin
        int j;
        j = tag_job[saved_tag];
        saved_seen[j]++;
        if (saved_seen[j] != 1) fail($sformatf("job %0d saved %0d times", j, saved_seen[j]));
        if (got_result[j]) finish_job(j);
      end
      // Refuse job ends now and then for a long stretch, as a write channel that takes no
      // addresses does, so that a report taken ahead of its save has to wait
      if (result_hold > 0) begin
        result_hold <= result_hold - 1;
        result_ready <= 1'b0;
      end else if (pick(300) == 0) begin
        result_hold <= 60 + pick(60);
        result_ready <= 1'b0;
      end else begin
        result_ready <= (pick(3) != 0);
      end
      // Count reports taken ahead of their save, and those still waiting when their save began
      if (dut.u_save.ahead) ahead_reports++;
      if (dut.u_save.start_valid && dut.u_save.start_ready && dut.u_save.ahead_valid_q) begin
        ahead_waits++;
      end

      // Hold the first reports taken ahead past their save's take, whatever the random stream
      if (dut.u_save.ahead && (ahead_reports <= 4)) begin
        result_hold <= 80;
        result_ready <= 1'b0;
      end
      if (result_valid && result_ready) begin
        int j;
        j = tag_job[result.tag];
        if (got_result[j]) fail($sformatf("second result of job %0d", j));
        got_result[j] = 1'b1;
        check_job(j, result);
        $display("%0t: job %0d flow %0d done, status %h, %0d bytes", $time, j, job_flow[j],
                 result.status, result.bytes_scanned);
        if (saved_seen[j] == 1) finish_job(j);
      end
    end
  end

  // Event trace
  logic debug = 1'b0;
  always @(posedge clk) begin
    if (debug && rst_n) begin
      if (job_valid && job_ready) $display("%0t trace: dispatch tag %0d", $time, job.tag);
      if (fill_valid && fill_ready)
        $display("%0t trace: fill bank %0d slot %0d", $time, fill.bank, fill.slot);
      if (table_valid && table_wr.last)
        $display("%0t trace: fill done bank %0d", $time, table_wr.bank);
      if (load_valid && load_ready)
        $display(
            "%0t trace: ctx beat tag %0d index %0d last %0d", $time, load.tag, load.index, load.last
        );
      if (dut.u_ctrl.start) $display("%0t trace: start entry %0d", $time, dut.u_ctrl.start_entry);
      if (dut.beat_valid && dut.beat_ready && (dut.beat_last || dut.beat_first))
        $display(
            "%0t trace: beat entry %0d pos %0d count %0d first %0d last %0d replay %0d",
            $time,
            dut.beat_entry,
            dut.beat_pos,
            dut.beat_count,
            dut.beat_first,
            dut.beat_last,
            dut.beat_replay
        );
      if (dut.end_valid)
        $display("%0t trace: scan end entry %0d bytes %0d", $time, dut.end_entry, dut.end_bytes);
      if (tjob_valid && tjob_ready) $display("%0t trace: track job tag %0d", $time, tjob.tag);
      if (tdone_valid) $display("%0t trace: track done tag %0d", $time, tdone.tag);
      if (tsave_req_valid && tsave_req_ready)
        $display("%0t trace: track save tag %0d", $time, tsave_tag);
      if (save_req_valid && save_req_ready)
        $display("%0t trace: save req tag %0d kind %0d", $time, save_req.tag, save_req.kind);
      if (save_done) $display("%0t trace: save done", $time);
      if (dut.u_ctrl.switch_armed_q)
        $display(
            "%0t trace: switch state %0d emit %0d beat v%0d r%0d hist_ok %0d cur %0d left %0d start_valid %0d",
            $time,
            dut.u_input.state_q,
            dut.u_input.emit,
            dut.beat_valid,
            dut.beat_ready,
            dut.hist_write_allowed,
            dut.u_input.cur_q.valid,
            dut.u_input.cur_left,
            dut.start_valid
        );
      if (dut.u_ctrl.switch_armed_q)
        $display(
            "%0t trace:   dstall %0d sstall %0d class_rdy %0d approx_rdy %0d item_rdy %0d dblk %0d pblk %0d dvalid %0d svalid %0d",
            $time,
            dut.u_scan.decode_stall,
            dut.u_scan.shift_stall,
            dut.u_scan.class_push_ready,
            dut.u_scan.approx_push_ready,
            dut.item_ready,
            dut.u_scan.decode_blocked,
            dut.u_scan.prefilter_blocked,
            dut.u_scan.decode_valid_q,
            dut.u_scan.shift_valid_q
        );
      if (table_valid && (table_wr.addr < 2 || table_wr.addr > 125))
        $display(
            "%0t trace: table beat bank %0d table %0d last %0d",
            $time,
            table_wr.bank,
            table_wr.table_id,
            table_wr.last
        );
    end
  end

  // Lane state: exactly one of nine, and scan exactly when bytes were counted a cycle before
  int         state_cycles[LANE_STATES];
  int         rate_cycles [LANE_STATES];
  int         rate_bytes = 0;
  logic [2:0] perf_bytes_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(lane_state) >= LANE_STATES) fail($sformatf("lane state %0d", lane_state));
      else state_cycles[int'(lane_state)]++;
      if (strict_tracker && (int'(lane_state) < LANE_STATES)) rate_cycles[int'(lane_state)]++;
      if (strict_tracker) rate_bytes += int'(perf_bytes);
      if ((lane_state == LANE_SCAN) != (perf_bytes_q != '0)) begin
        fail($sformatf("lane state %0d with %0d bytes counted", lane_state, perf_bytes_q));
      end
    end
    perf_bytes_q <= rst_n ? perf_bytes : '0;
  end

  // Flow switch reports
  int scan_job = -1;
  int scan_previous = -1;

  always @(posedge clk) begin
    if (tjob_valid && tjob_ready) begin
      scan_previous = scan_job;
      scan_job = tag_job[tjob.tag];
    end
    if (switch_valid) begin
      switch_reports++;
      $display("%0t: cached flow switch of %0d cycles", $time, switch_cycles);
      // A dense ruleset can hold the lane on candidates, so the bound is measured on sparse jobs
      if ((scan_previous >= FIRST_SPARSE) && (switch_cycles > switch_worst)) begin
        switch_worst = switch_cycles;
      end
    end
  end

  // Job list
  task automatic make_job(input int j, input int f, input int slot, input int epoch,
                          input logic start, input int offset, input int len);
    job_flow[j] = f;
    job_slot[j] = slot;
    job_epoch[j] = epoch;
    job_start[j] = start;
    job_end[j] = 1'b0;
    job_offset[j] = offset;
    job_len[j] = len;
    job_error_at[j] = -1;
    job_ctx_error[j] = 1'b0;
    job_budget[j] = 0;
    for (int i = 0; i < MAX_LEN; i++) job_bytes[j][i] = 8'($urandom);
    if (has_approx(slot)) plant_approx(j, slot);
  endtask

  // Plant approximate literals, exact or with one edit, some across the job's ends
  task automatic plant_approx(input int j, input int slot);
    for (int copy = 0; copy < 1 + job_len[j] / 48; copy++) begin
      int lit;
      int at;
      int edit;
      int length;
      logic [7:0] planted[APPROX_MAX_LEN + 1];
      lit = pick(AX_LITS);
      length = ax_len[slot][lit];
      for (int index = 0; index < length; index++) begin
        planted[index] = ax_bytes[slot][lit][index];
        if (ax_nocase[slot][lit] && (planted[index] >= 97) && (planted[index] <= 122) &&
            (pick(2) == 0)) begin
          planted[index] = planted[index] - 8'd32;
        end
      end
      edit = pick(4);
      if (edit == 1) begin
        planted[pick(length)] = 8'($urandom);
      end else if (edit == 2) begin
        int gone;
        gone = pick(length);
        for (int index = gone; index < length - 1; index++) planted[index] = planted[index+1];
        length--;
      end else if (edit == 3) begin
        int extra;
        extra = pick(length + 1);
        for (int index = length; index > extra; index--) planted[index] = planted[index-1];
        planted[extra] = 8'($urandom);
        length++;
      end
      at = pick(MAX_LEN + length) - length;
      for (int index = 0; index < length; index++) begin
        if ((at + index >= 0) && (at + index < MAX_LEN)) job_bytes[j][at+index] = planted[index];
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("debug")) debug = 1'b1;
    void'($value$plusargs("timeout=%d", timeout_cycles));
    // Print the seed before seeding, because Icarus writes the next state back into it
    $display("lane unit test, seed %0d", seed);
    void'($urandom(seed));
    cfg = '0;
    cfg.generation = 32'h1234;
    job_valid = 1'b0;
    job = '0;
    pay_valid = 1'b0;
    pay = '0;
    load_valid = 1'b0;
    load = '0;
    cand_ready = 1'b0;
    hist_valid = 1'b0;
    hist_pos = '0;
    hold_valid = 1'b0;
    hold_pos = '0;
    event_wait = 1'b0;
    tjob_ready = 1'b0;
    mark_wait = 1'b0;
    class_ready = 1'b0;
    tctx_ready = 1'b0;
    tdone_valid = 1'b0;
    tdone = '0;
    result_ready = 1'b0;
    read_live[0] = 1'b0;
    read_live[1] = 1'b0;
    for (int f = 0; f < FLOWS; f++) begin
      flow_valid[f] = 1'b0;
      flow_next[f] = 0;
      flow_restart[f] = 0;
      flow_loss[f] = 1'b0;
      flow_loss_at[f] = 0;
      flow_busy[f] = 0;
      flow_base[f] = 0;
      store_valid[f] = 1'b0;
      store_header[f] = '0;
      store_tail[f] = '0;
    end
    for (int j = 0; j < JOBS; j++) begin
      job_done[j] = 1'b0;
      mark_seen[j] = -1;
      saved_seen[j] = 0;
      got_result[j] = 1'b0;
      got_class_last[j] = 1'b0;
      got_tjob[j] = 1'b0;
      got_tctx[j] = 0;
      for (int i = 0; i < MAX_LEN; i++) begin
        got_pf[j][i] = '0;
        got_ob[j][i] = 0;
        got_class[j][i] = '0;
        got_class_n[j][i] = 0;
        for (int lit = 0; lit < AX_LITS; lit++) got_ax[j][i][lit] = '0;
      end
    end
    for (int k = 0; k < LANE_STATES; k++) begin
      state_cycles[k] = 0;
      rate_cycles[k]  = 0;
    end
    build_tables();

    // Directed jobs: start, continue, overlap with changed bytes, gap, state reset, DMA
    // error, context error, budget abort and flow end
    make_job(0, 0, 0, 1, 1'b1, 1000, 300);
    make_job(1, 1, 1, 1, 1'b1, 0, 200);
    make_job(2, 0, 0, 1, 1'b0, 1300, 250);
    make_job(3, 1, 1, 1, 1'b0, 200, 7);
    make_job(4, 0, 0, 1, 1'b0, 1500, 120);
    make_job(5, 1, 1, 1, 1'b0, 500, 180);
    make_job(6, 2, 0, 1, 1'b1, 40, 400);
    job_error_at[6] = 96;
    make_job(7, 0, 0, 1, 1'b0, 1620, 90);
    make_job(8, 1, 1, 2, 1'b0, 680, 150);
    make_job(9, 3, 2, 1, 1'b1, 7, 333);
    make_job(10, 2, 0, 1, 1'b0, 136, 100);
    job_ctx_error[10] = 1'b1;
    make_job(11, 0, 0, 1, 1'b0, 1600, 50);
    make_job(12, 3, 2, 1, 1'b0, 340, 600);
    job_budget[12] = 60;
    make_job(13, 1, 1, 2, 1'b0, 830, 64);
    job_end[13] = 1'b1;
    make_job(14, 3, 2, 1, 1'b0, 940, 100);

    // A flow whose stream ends at 2^32, then a job of it that lies wholly before that end
    flow_base[TOP_FLOW] = 64'h1_0000_0000 - STREAM;
    make_job(15, TOP_FLOW, 0, 1, 1'b1, STREAM - 300, 300);
    make_job(16, TOP_FLOW, 0, 1, 1'b0, STREAM - 100, 100);

    // The overlap of job 4 repeats job 2's bytes with three of them changed
    for (int i = 0; i < 50; i++) job_bytes[4][i] = job_bytes[2][200+i];
    for (int c = 0; c < 3; c++) job_bytes[4][49-3*c] = ~job_bytes[4][49-3*c];

    // Random jobs, continuing, overlapping or leaving gaps
    for (int j = FIRST_RANDOM; j < FIRST_SPARSE; j++) begin
      int f;
      f = pick(RANDOM_FLOWS);
      // Some jobs scan a ruleset whose approximate hits rarely meet a prefilter item
      make_job(j, f, (pick(4) == 0) ? SPARSE_APPROX_SLOT : f % 3, 2, (pick(9) == 0), 0,
               1 + pick(MAX_LEN));
      if (pick(5) == 0) job_error_at[j] = pick(job_len[j]);
      // An abort ends the payload before any error beat, so budget jobs carry no error
      if (pick(8) == 0) begin
        job_budget[j]   = 20 + pick(100);
        job_error_at[j] = -1;
      end
      if (pick(12) == 0) job_end[j] = 1'b1;
    end

    // Jobs on a ruleset with few candidates, for the flow switch time
    for (int j = FIRST_SPARSE; j < JOBS; j++) begin
      make_job(j, j % RANDOM_FLOWS, SPARSE_SLOT, 1, 1'b0, 0, 200 + pick(200));
    end

    // Jobs on a ruleset with no candidate at all, for the scan rate behind the tracker
    for (int j = FIRST_RATE; j < JOBS; j++) begin
      make_job(j, j % RANDOM_FLOWS, QUIET_SLOT, 1, 1'b0, 0, MAX_LEN - pick(64));
    end

    // Reset
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fork
      dispatch_all();
    join_none

    fork
      begin
        wait (completed == JOBS);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        fail("timeout");
        $display(
            "state: input %0d cur %0d left %0d next %0d buffered %0d, ctrl valid %b started %b scanned %b tracked %b verify %0d retire %0d, save %0d",
            dut.u_input.state_q, dut.u_input.cur_q.valid, dut.u_input.cur_left,
            dut.u_input.next_q.valid, dut.u_input.buffered_q, dut.u_ctrl.valid_q,
            dut.u_ctrl.started_q, dut.u_ctrl.scanned_q, dut.u_ctrl.tracked_q,
            dut.u_ctrl.verify_ptr_q, dut.u_ctrl.retire_ptr_q, dut.u_save.state_q);
        $display("state: ctx ready %b bank ready %b start_valid %0d beat v%0d r%0d dispatched %0d",
                 dut.ctx_ready, dut.entry_bank_ready, dut.start_valid, dut.beat_valid,
                 dut.beat_ready, dispatched);
        $display(
            "state: dstall %0d sstall %0d class_rdy %0d approx_rdy %0d item_rdy %0d hist_ok %0d keep %0d write %0d verify_active %0d mark %0d/%0d hold %0d/%0d",
            dut.u_scan.decode_stall, dut.u_scan.shift_stall, dut.u_scan.class_push_ready,
            dut.u_scan.approx_push_ready, dut.item_ready, dut.hist_write_allowed,
            dut.u_history.keep_from_q, dut.u_history.write_index_q, dut.verify_active, mark.tag,
            mark.pos, hold_valid, hold_pos);
        $display(
            "state: delta %0d %0d active %b scan_from %0d %0d tail %0d %0d jobs %0d %0d offsets %0d %0d p1 first %0d replay %0d pos %0d",
            dut.u_history.delta_q[0], dut.u_history.delta_q[1], dut.u_history.entry_active_q,
            dut.ctx_scan_from[0], dut.ctx_scan_from[1], dut.ctx_tail_len[0], dut.ctx_tail_len[1],
            tag_job[dut.entry_tag[0]], tag_job[dut.entry_tag[1]], dut.entry_offset[0],
            dut.entry_offset[1], dut.u_scan.decode_q.first, dut.u_scan.decode_q.replay,
            dut.u_scan.decode_q.pos);
        $display(
            "state: merge scan_pos %0d %0d done %b from %0d %0d seen %b fed %b adone %b awm %0d/%0d group %0d head %0d cand %0d",
            dut.u_cand.scan_pos_q[0], dut.u_cand.scan_pos_q[1], dut.u_cand.scan_done_q,
            dut.u_cand.scan_from_q[0], dut.u_cand.scan_from_q[1], dut.u_cand.approx_seen_q,
            dut.u_cand.approx_fed_q, dut.u_cand.approx_done_q, dut.approx_watermark.tag,
            dut.approx_watermark.pos, dut.u_cand.group_valid, dut.u_cand.group.entry, cand_valid);
      end
    join_any
    repeat (20) @(posedge clk);
    if (!idle) fail("lane not idle at the end");
    $display("jobs %0d, candidates %0d, history reads %0d, switch reports %0d", completed,
             cand_count, hist_checks, switch_reports);
    $display("approximate hits %0d, cycles with a start held for a save %0d", ax_hits,
             held_starts);
    if (ax_hits == 0) fail("no approximate hit seen");
    $display("reports ahead of their save %0d, of them still waiting at their save's take %0d",
             ahead_reports, ahead_waits);
    if (ahead_reports == 0) fail("no job reported ahead of its save");
    if (ahead_waits == 0) fail("no report ahead waited past its save's take");
    $display("lane states: scan %0d replay %0d idle %0d payload %0d context %0d bank %0d end %0d verifier %0d tracker %0d",
             state_cycles[0], state_cycles[1], state_cycles[2], state_cycles[3], state_cycles[4],
             state_cycles[5], state_cycles[6], state_cycles[7], state_cycles[8]);
    if (state_cycles[LANE_VERIFIER] == 0) fail("lane never held by the verifier");
    if (state_cycles[LANE_TRACKER] == 0) fail("lane never held by the tracker");
    $display("measured: worst cached flow switch on sparse jobs %0d cycles, target 8", switch_worst);
    begin
      int held;
      real rate;
      held = rate_cycles[LANE_VERIFIER] + rate_cycles[LANE_TRACKER];
      rate = real'(rate_bytes) / real'(rate_cycles[LANE_SCAN] + held);
      $display("measured: rate jobs %0d bytes, scan %0d verifier %0d tracker %0d cycles, %0.2f bytes per cycle, target 3.8",
               rate_bytes, rate_cycles[LANE_SCAN], rate_cycles[LANE_VERIFIER],
               rate_cycles[LANE_TRACKER], rate);
      if (rate < 3.8) fail($sformatf("rate jobs scan %0.2f bytes per cycle, below 3.8", rate));
      if (held > 8 * (JOBS - FIRST_RATE)) begin
        fail($sformatf("rate jobs held %0d cycles, above 8 per job", held));
      end
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
