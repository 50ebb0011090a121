// Scan lane

module ppk_lane
  import ppk_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Lanes are identical, the index only names the instance
    parameter int unsigned LANE_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic     clk,
    /* verilator lint_off SYNCASYNCNET */
    // Bound checkers sample the reset in their disable clauses
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // A lane uses the generation and the cycle budget only
    input ppk_cfg_t csr_all_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Dispatch
    input  logic            dispatch_lane_job_valid,
    output logic            lane_dispatch_job_ready,
    input  ppk_job_t        dispatch_all_job,
    output ppk_lane_banks_t lane_dispatch_banks,

    // Payload
    input  logic         dma_lane_payload_valid,
    output logic         lane_dma_payload_ready,
    input  ppk_payload_t dma_lane_payload,
    output logic         lane_dma_beat_consumed,
    output logic         lane_dma_abort,
    output logic         lane_dma_pace_hold,

    // Context load and save
    input  logic          ctx_lane_load_valid,
    output logic          lane_ctx_load_ready,
    input  ppk_ctx_beat_t ctx_lane_load,
    output logic          lane_ctx_save_req_valid,
    input  logic          ctx_lane_save_req_ready,
    output ppk_save_req_t lane_ctx_save_req,
    output logic          lane_ctx_save_valid,
    input  logic          ctx_lane_save_ready,
    output ppk_ctx_beat_t lane_ctx_save,
    input  logic          ctx_lane_save_done,
    input  logic          ctx_lane_known_valid,
    input  logic [TAG_W-1:0] ctx_lane_known_tag,

    // Table banks
    output logic          lane_rsm_fill_req_valid,
    input  logic          rsm_lane_fill_req_ready,
    output ppk_fill_req_t lane_rsm_fill_req,
    input  logic          rsm_lane_table_wr_valid,
    input  ppk_table_wr_t rsm_lane_table_wr,

    // Verifier
    output logic                              lane_verify_cand_valid,
    input  logic                              verify_lane_cand_ready,
    output ppk_cand_t                         lane_verify_cand,
    output ppk_watermark_t                    lane_verify_watermark,
    input  logic                              verify_lane_hist_valid,
    input  logic           [       POS_W-1:0] verify_lane_hist_pos,
    output logic           [TAIL_BYTES*8-1:0] lane_verify_hist_data,
    output logic           [TAIL_BYTES*8-1:0] lane_verify_hist_folded,
    output logic           [   LIT_LEN_W-1:0] lane_verify_hist_len,
    input  logic                              verify_lane_hold_valid,
    input  logic           [       POS_W-1:0] verify_lane_hold_pos,
    input  logic                              verify_lane_event_wait,

    // Tracker
    output logic                        lane_track_job_valid,
    input  logic                        track_lane_job_ready,
    output ppk_track_job_t              lane_track_job,
    output logic                        lane_track_class_valid,
    input  logic                        track_lane_class_ready,
    output ppk_class_beat_t             lane_track_class,
    output logic                        lane_track_ctx_valid,
    input  logic                        track_lane_ctx_ready,
    output ppk_ctx_beat_t               lane_track_ctx,
    output logic                        lane_track_save_req_valid,
    input  logic                        track_lane_save_req_ready,
    output logic            [TAG_W-1:0] lane_track_save_tag,
    input  logic                        track_lane_save_valid,
    output logic                        lane_track_save_ready,
    input  ppk_ctx_beat_t               track_lane_save,
    input  logic            [      7:0] track_lane_save_count,
    input  logic                        track_lane_save_decided,
    input  logic                        track_lane_save_dropped,
    input  logic                        track_lane_done_valid,
    output logic                        lane_track_done_ready,
    input  ppk_track_done_t             track_lane_done,
    input  logic                        track_lane_mark_wait,

    // Result writer
    output logic           lane_result_done_valid,
    input  logic           result_lane_done_ready,
    output ppk_lane_done_t lane_result_done,
    output logic           lane_result_saved_valid,
    output logic [TAG_W-1:0] lane_result_saved_tag,

    // Performance and status
    output logic        lane_csr_switch_valid,
    output logic [15:0] lane_csr_switch_cycles,
    output logic        lane_csr_stall,
    output logic [ 2:0] lane_csr_bytes,
    output logic        lane_csr_idle,
    output ppk_lane_state_e lane_csr_state
);

  // Queue and entry state
  logic                                                   alloc_valid;
  logic                                                   alloc_entry;
  logic           [           1:0]                        entry_valid;
  logic           [           1:0][       TAG_W-1:0]      entry_tag;
  logic           [           1:0][      SLOT_W-1:0]      entry_slot;
  logic           [           1:0][     EPOCH_W-1:0]      entry_epoch;
  logic           [           1:0][       POS_W-1:0]      entry_offset;
  logic           [           1:0]                        entry_flow_start;
  logic           [           1:0]                        entry_bank;
  logic           [           1:0]                        entry_bank_ready;
  logic           [           1:0]                        entry_track_turn;
  logic                                                   verify_entry;
  logic                                                   verify_active;
  logic           [           1:0]                        merge_done;
  logic                                                   track_job_sent;
  logic                                                   queue_idle;

  // Context decisions
  logic           [           1:0]                        ctx_complete;
  logic           [           1:0]                        ctx_ready;
  logic           [           1:0][      MARK_W-1:0]      ctx_scan_from;
  logic           [           1:0][             7:0]      ctx_tail_len;
  logic           [           1:0]                        ctx_track_clear;
  logic           [           1:0][    STATUS_W-1:0]      ctx_status;
  logic           [           1:0]                        ctx_discard;
  logic           [           1:0]                        ctx_loss_valid;
  logic           [           1:0][       POS_W-1:0]      ctx_loss_offset;
  logic           [           1:0][  TAIL_BYTES-1:0][7:0] ctx_tail;
  logic           [           1:0][  TAIL_BYTES-1:0][7:0] ctx_tail_folded;
  logic                                                   fold_bank;
  logic                                                   class_allowed;
  logic                                                   scan_class_valid;
  logic           [LANE_BYTES-1:0][             7:0]      fold_bytes;
  logic           [LANE_BYTES-1:0][             7:0]      fold_folded;

  // Job start and end
  logic                                                   start_valid;
  logic                                                   start_ready;
  logic                                                   start_entry;
  logic           [     TAG_W-1:0]                        start_tag;
  logic           [    SLOT_W-1:0]                        start_slot;
  logic                                                   start_bank;
  logic           [     POS_W-1:0]                        start_offset;
  logic           [    MARK_W-1:0]                        start_scan_from;
  logic           [           7:0]                        start_tail_len;
  logic                                                   end_valid;
  logic                                                   end_entry;
  logic           [          31:0]                        end_bytes;
  logic           [    MARK_W-1:0]                        end_pos;
  logic                                                   end_overlap;
  logic           [          15:0]                        end_mismatch;
  logic                                                   end_error;
  logic                                                   end_budget;
  logic                                                   payload_waiting;
  logic                                                   run_entry;
  logic           [           2:0]                        perf_bytes;
  logic                                                   perf_first_byte;
  logic                                                   perf_scan;
  logic                                                   perf_replay;
  logic                                                   perf_running;
  logic                                                   perf_staged;
  logic                                                   perf_hold_verifier;
  logic                                                   perf_hold_history;
  logic                                                   perf_hold_tracker;

  // Presented bytes
  logic                                                   beat_valid;
  logic                                                   beat_ready;
  logic                                                   beat_entry;
  logic           [     TAG_W-1:0]                        beat_tag;
  logic           [    SLOT_W-1:0]                        beat_slot;
  logic                                                   beat_bank;
  logic           [     POS_W-1:0]                        beat_pos;
  logic           [           2:0]                        beat_count;
  logic           [LANE_BYTES-1:0][             7:0]      beat_bytes;
  logic                                                   beat_first;
  logic                                                   beat_replay;
  logic                                                   beat_last;

  // History writes
  logic                                                   hist_write_valid;
  logic                                                   hist_write_entry;
  logic                                                   hist_write_first;
  logic                                                   hist_write_replay;
  logic                                                   hist_write_last;
  logic           [           2:0]                        hist_write_count;
  logic           [LANE_BYTES-1:0][             7:0]      hist_write_bytes;
  logic           [LANE_BYTES-1:0][             7:0]      hist_write_folded;
  logic                                                   hist_write_allowed;
  logic           [           1:0][  TAIL_BYTES-1:0][7:0] save_tail;
  logic           [           1:0][             7:0]      save_tail_len;

  // Approximate matcher
  logic                                                   approx_valid;
  logic                                                   approx_ready;
  logic           [     TAG_W-1:0]                        approx_tag;
  logic           [    SLOT_W-1:0]                        approx_slot;
  logic           [     POS_W-1:0]                        approx_pos;
  logic           [LANE_BYTES-1:0]                        approx_byte_valid;
  logic           [LANE_BYTES-1:0][             7:0]      approx_bytes;
  logic           [LANE_BYTES-1:0][             7:0]      approx_folded;
  logic                                                   approx_restart;
  logic                                                   approx_replay;
  logic                                                   approx_bank;
  logic                                                   approx_take_valid;
  logic                                                   approx_take_entry;
  logic                                                   approx_take_scan;
  logic                                                   approx_take_last;
  logic                                                   approx_cand_valid;
  logic                                                   approx_cand_ready;
  ppk_cand_t                                              approx_cand;
  ppk_watermark_t                                         approx_watermark;
  ppk_watermark_t                                         approx_early_watermark;
  logic           [           1:0]                        approx_bank_busy;
  logic           [           1:0][                  5:0] approx_replay_bytes;
  logic                                                   approx_replay_valid;
  logic                                                   approx_replay_ready;
  ppk_approx_replay_t                                     approx_replay_beat;
  logic                                                   approx_replay_live;
  logic                                                   approx_replay_release;
  logic           [     TAG_W-1:0]                        approx_replay_release_tag;

  // Candidate groups and progress
  logic                                                   item_valid;
  logic                                                   item_ready;
  logic                                                   item_tail;
  logic                                                   item_entry;
  logic           [     TAG_W-1:0]                        item_tag;
  logic           [    SLOT_W-1:0]                        item_slot;
  logic           [     POS_W-1:0]                        item_pos;
  logic           [LANE_BYTES-1:0][     BUCKETS-1:0]      item_fire;
  logic           [LANE_BYTES-1:0]                        item_one_byte;
  logic           [LANE_BYTES-1:0][       REC_W-1:0]      item_fanout_rec;
  logic           [LANE_BYTES-1:0][FANOUT_CNT_W-1:0]      item_fanout_cnt;
  logic                                                   progress_valid;
  logic                                                   progress_entry;
  logic           [    MARK_W-1:0]                        progress_end;
  logic                                                   progress_last;
  logic                                                   pipe_busy;
  logic                                                   merge_busy;

  // Job end
  logic                                                   save_valid;
  logic                                                   save_ready;
  logic           [     TAG_W-1:0]                        save_tag;
  logic           [    FLOW_W-1:0]                        save_flow_id;
  logic           [    SLOT_W-1:0]                        save_slot;
  logic           [   EPOCH_W-1:0]                        save_epoch;
  ppk_save_kind_e                                         save_kind;
  logic           [  STATUS_W-1:0]                        save_status;
  logic           [    MARK_W-1:0]                        save_next_offset;
  logic           [     POS_W-1:0]                        save_last_offset;
  logic                                                   save_loss_valid;
  logic           [     POS_W-1:0]                        save_loss_offset;
  logic           [          31:0]                        save_bytes;
  logic           [          15:0]                        save_mismatch;
  logic                                                   save_entry;
  logic                                                   save_fits;
  logic                                                   save_streaming;
  logic                                                   save_busy;

  // Job queue, banks and sequencing
  ppk_lane_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .dispatch_valid  (dispatch_lane_job_valid),
      .dispatch_ready  (lane_dispatch_job_ready),
      .dispatch_job    (dispatch_all_job),
      .banks           (lane_dispatch_banks),
      .approx_busy     (approx_bank_busy),
      .fill_valid      (lane_rsm_fill_req_valid),
      .fill_ready      (rsm_lane_fill_req_ready),
      .fill            (lane_rsm_fill_req),
      .table_wr_valid  (rsm_lane_table_wr_valid),
      .table_wr        (rsm_lane_table_wr),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_entry),
      .entry_valid     (entry_valid),
      .entry_tag       (entry_tag),
      .entry_slot      (entry_slot),
      .entry_epoch     (entry_epoch),
      .entry_offset    (entry_offset),
      .entry_flow_start(entry_flow_start),
      .entry_bank      (entry_bank),
      .entry_bank_ready(entry_bank_ready),
      .entry_track_turn(entry_track_turn),
      .ctx_known_valid (ctx_lane_known_valid),
      .ctx_known_tag   (ctx_lane_known_tag),
      .ctx_complete    (ctx_complete),
      .ctx_ready       (ctx_ready),
      .ctx_scan_from   (ctx_scan_from),
      .ctx_tail_len    (ctx_tail_len),
      .ctx_track_clear (ctx_track_clear),
      .ctx_status      (ctx_status),
      .ctx_discard     (ctx_discard),
      .ctx_loss_valid  (ctx_loss_valid),
      .ctx_loss_offset (ctx_loss_offset),
      .start_valid     (start_valid),
      .start_ready     (start_ready),
      .start_entry     (start_entry),
      .start_tag       (start_tag),
      .start_slot      (start_slot),
      .start_bank      (start_bank),
      .start_offset    (start_offset),
      .start_scan_from (start_scan_from),
      .start_tail_len  (start_tail_len),
      .end_valid       (end_valid),
      .end_entry       (end_entry),
      .end_bytes       (end_bytes),
      .end_pos         (end_pos),
      .end_overlap     (end_overlap),
      .end_mismatch    (end_mismatch),
      .end_error       (end_error),
      .end_budget      (end_budget),
      .payload_waiting (payload_waiting),
      .perf_bytes      (perf_bytes),
      .perf_first_byte (perf_first_byte),
      .perf_scan       (perf_scan),
      .perf_replay     (perf_replay),
      .perf_running    (perf_running),
      .perf_staged     (perf_staged),
      .perf_held       (beat_valid && !beat_ready),
      .perf_hold_verifier(perf_hold_verifier),
      .perf_hold_history(perf_hold_history),
      .perf_hold_tracker(perf_hold_tracker),
      .perf_mark_wait  (track_lane_mark_wait),
      .perf_event_wait (verify_lane_event_wait),
      .track_job_valid (lane_track_job_valid),
      .track_job_ready (track_lane_job_ready),
      .track_job       (lane_track_job),
      .track_job_sent  (track_job_sent),
      .track_done_valid(track_lane_done_valid),
      .track_done_ready(lane_track_done_ready),
      .track_done      (track_lane_done),
      .verify_entry    (verify_entry),
      .verify_active   (verify_active),
      .merge_done      (merge_done),
      .save_valid      (save_valid),
      .save_ready      (save_ready),
      .save_tag        (save_tag),
      .save_flow_id    (save_flow_id),
      .save_slot       (save_slot),
      .save_epoch      (save_epoch),
      .save_kind       (save_kind),
      .save_status     (save_status),
      .save_next_offset(save_next_offset),
      .save_last_offset(save_last_offset),
      .save_loss_valid (save_loss_valid),
      .save_loss_offset(save_loss_offset),
      .save_bytes      (save_bytes),
      .save_mismatch   (save_mismatch),
      .save_entry      (save_entry),
      .save_fits       (save_fits),
      .save_streaming  (save_streaming),
      .dma_pace_hold   (lane_dma_pace_hold),
      .switch_valid    (lane_csr_switch_valid),
      .switch_cycles   (lane_csr_switch_cycles),
      .stall           (lane_csr_stall),
      .idle            (queue_idle),
      .state           (lane_csr_state)
  );

  // Context load
  ppk_lane_ctx u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .generation      (csr_all_cfg.generation),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_entry),
      .entry_valid     (entry_valid),
      .entry_tag       (entry_tag),
      .entry_slot      (entry_slot),
      .entry_epoch     (entry_epoch),
      .entry_offset    (entry_offset),
      .entry_flow_start(entry_flow_start),
      .entry_bank      (entry_bank),
      .entry_bank_ready(entry_bank_ready),
      .entry_track_turn(entry_track_turn),
      .load_valid      (ctx_lane_load_valid),
      .load_ready      (lane_ctx_load_ready),
      .load_beat       (ctx_lane_load),
      .track_valid     (lane_track_ctx_valid),
      .track_ready     (track_lane_ctx_ready),
      .track_beat      (lane_track_ctx),
      .class_tag       (lane_track_class.tag),
      .class_allowed   (class_allowed),
      .replay_need     (approx_replay_bytes),
      .replay_valid    (approx_replay_valid),
      .replay_ready    (approx_replay_ready),
      .replay_beat     (approx_replay_beat),
      .replay_live     (approx_replay_live),
      .replay_release  (approx_replay_release),
      .replay_release_tag(approx_replay_release_tag),
      .fold_bank       (fold_bank),
      .fold_bytes      (fold_bytes),
      .fold_folded     (fold_folded),
      .ctx_complete    (ctx_complete),
      .ctx_ready       (ctx_ready),
      .ctx_scan_from   (ctx_scan_from),
      .ctx_tail_len    (ctx_tail_len),
      .ctx_track_clear (ctx_track_clear),
      .ctx_status      (ctx_status),
      .ctx_discard     (ctx_discard),
      .ctx_loss_valid  (ctx_loss_valid),
      .ctx_loss_offset (ctx_loss_offset),
      .ctx_tail        (ctx_tail),
      .ctx_tail_folded (ctx_tail_folded)
  );

  // Input buffer, aligner and trimmer
  ppk_lane_input u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .payload_valid  (dma_lane_payload_valid),
      .payload_ready  (lane_dma_payload_ready),
      .payload        (dma_lane_payload),
      .beat_consumed  (lane_dma_beat_consumed),
      .payload_waiting(payload_waiting),
      .start_valid    (start_valid),
      .start_ready    (start_ready),
      .start_entry    (start_entry),
      .start_tag      (start_tag),
      .start_slot     (start_slot),
      .start_bank     (start_bank),
      .start_offset   (start_offset),
      .start_scan_from(start_scan_from),
      .start_tail_len (start_tail_len),
      .bank_replay    ({2{6'(LANE_REPLAY_BYTES)}}),
      .run_entry      (run_entry),
      .run_tail       (ctx_tail[run_entry]),
      .cycle_budget   (csr_all_cfg.cycle_budget),
      .dma_abort      (lane_dma_abort),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat_entry     (beat_entry),
      .beat_tag       (beat_tag),
      .beat_slot      (beat_slot),
      .beat_bank      (beat_bank),
      .beat_pos       (beat_pos),
      .beat_count     (beat_count),
      .beat_bytes     (beat_bytes),
      .beat_first     (beat_first),
      .beat_replay    (beat_replay),
      .beat_last      (beat_last),
      .end_valid      (end_valid),
      .end_entry      (end_entry),
      .end_bytes      (end_bytes),
      .end_pos        (end_pos),
      .end_overlap    (end_overlap),
      .end_mismatch   (end_mismatch),
      .end_error      (end_error),
      .end_budget     (end_budget),
      .perf_bytes     (perf_bytes),
      .perf_first_byte(perf_first_byte),
      .perf_scan      (perf_scan),
      .perf_replay    (perf_replay),
      .perf_running   (perf_running),
      .perf_staged    (perf_staged)
  );

  // Hold the job's class beats, and so its positions in the tracker, until its restore is in
  assign lane_track_class_valid = scan_class_valid && class_allowed;

  // Decode and prefilter pipeline
  ppk_lane_scan u_scan (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_wr_valid    (rsm_lane_table_wr_valid),
      .table_wr          (rsm_lane_table_wr),
      .beat_valid        (beat_valid),
      .beat_ready        (beat_ready),
      .beat_entry        (beat_entry),
      .beat_tag          (beat_tag),
      .beat_slot         (beat_slot),
      .beat_bank         (beat_bank),
      .beat_pos          (beat_pos),
      .beat_count        (beat_count),
      .beat_bytes        (beat_bytes),
      .beat_first        (beat_first),
      .beat_replay       (beat_replay),
      .beat_last         (beat_last),
      .fold_bank         (fold_bank),
      .fold_bytes        (fold_bytes),
      .fold_folded       (fold_folded),
      .hist_write_valid  (hist_write_valid),
      .hist_write_entry  (hist_write_entry),
      .hist_write_first  (hist_write_first),
      .hist_write_replay (hist_write_replay),
      .hist_write_last   (hist_write_last),
      .hist_write_count  (hist_write_count),
      .hist_write_bytes  (hist_write_bytes),
      .hist_write_folded (hist_write_folded),
      .hist_write_allowed(hist_write_allowed),
      .track_job_sent    (track_job_sent),
      .class_valid       (scan_class_valid),
      .class_ready       (track_lane_class_ready && class_allowed),
      .class_beat        (lane_track_class),
      .approx_valid      (approx_valid),
      .approx_ready      (approx_ready),
      .approx_tag        (approx_tag),
      .approx_slot       (approx_slot),
      .approx_pos        (approx_pos),
      .approx_byte_valid (approx_byte_valid),
      .approx_bytes      (approx_bytes),
      .approx_folded     (approx_folded),
      .approx_restart    (approx_restart),
      .approx_replay     (approx_replay),
      .approx_bank       (approx_bank),
      .approx_take_valid (approx_take_valid),
      .approx_take_entry (approx_take_entry),
      .approx_take_scan  (approx_take_scan),
      .approx_take_last  (approx_take_last),
      .item_valid        (item_valid),
      .item_ready        (item_ready),
      .item_tail         (item_tail),
      .item_entry        (item_entry),
      .item_tag          (item_tag),
      .item_slot         (item_slot),
      .item_pos          (item_pos),
      .item_fire         (item_fire),
      .item_one_byte     (item_one_byte),
      .item_fanout_rec   (item_fanout_rec),
      .item_fanout_cnt   (item_fanout_cnt),
      .progress_valid    (progress_valid),
      .progress_entry    (progress_entry),
      .progress_end      (progress_end),
      .progress_last     (progress_last),
      .pipe_busy         (pipe_busy),
      .hold_verifier     (perf_hold_verifier),
      .hold_history      (perf_hold_history),
      .hold_tracker      (perf_hold_tracker)
  );

  // History window
  ppk_history u_history (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid && start_ready),
      .start_entry      (start_entry),
      .write_valid      (hist_write_valid),
      .write_entry      (hist_write_entry),
      .write_first      (hist_write_first),
      .write_replay     (hist_write_replay),
      .write_last       (hist_write_last),
      .write_count      (hist_write_count),
      .write_bytes      (hist_write_bytes),
      .write_folded     (hist_write_folded),
      .write_scan_from  (ctx_scan_from[hist_write_entry]),
      .write_tail_len   (ctx_tail_len[hist_write_entry]),
      .write_tail_bytes (ctx_tail[hist_write_entry]),
      .write_tail_folded(ctx_tail_folded[hist_write_entry]),
      .write_allowed    (hist_write_allowed),
      .save_tail        (save_tail),
      .save_tail_len    (save_tail_len),
      .verify_entry     (verify_entry),
      .hist_valid       (verify_lane_hist_valid),
      .hist_pos         (verify_lane_hist_pos),
      .hist_data        (lane_verify_hist_data),
      .hist_folded      (lane_verify_hist_folded),
      .hist_len         (lane_verify_hist_len),
      .hold_valid       (verify_lane_hold_valid),
      .hold_pos         (verify_lane_hold_pos),
      .mark_pos         (lane_verify_watermark.pos)
  );

  // Approximate matcher
  ppk_approx u_approx (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_wr_valid   (rsm_lane_table_wr_valid),
      .table_wr         (rsm_lane_table_wr),
      .active_bank      (approx_bank),
      .in_valid         (approx_valid),
      .in_ready         (approx_ready),
      .in_tag           (approx_tag),
      .in_slot          (approx_slot),
      .in_pos           (approx_pos),
      .in_byte_valid    (approx_byte_valid),
      .in_bytes         (approx_bytes),
      .in_folded        (approx_folded),
      .in_restart       (approx_restart),
      .in_replay        (approx_replay),
      .approx_cand_valid(approx_cand_valid),
      .approx_cand_ready(approx_cand_ready),
      .approx_cand      (approx_cand),
      .approx_watermark (approx_watermark),
      .approx_early_watermark(approx_early_watermark),
      .bank_busy        (approx_bank_busy),
      .replay_bytes     (approx_replay_bytes),
      .replay_valid     (approx_replay_valid),
      .replay_ready     (approx_replay_ready),
      .replay_beat      (approx_replay_beat),
      .replay_live      (approx_replay_live),
      .replay_release   (approx_replay_release),
      .replay_release_tag(approx_replay_release_tag)
  );

  // Candidate stream
  ppk_lane_cand u_cand (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid && start_ready),
      .start_entry      (start_entry),
      .start_scan_from  (start_scan_from),
      .entry_tag        (entry_tag),
      .verify_entry     (verify_entry),
      .verify_active    (verify_active),
      .item_valid       (item_valid),
      .item_ready       (item_ready),
      .item_tail        (item_tail),
      .item_entry       (item_entry),
      .item_tag         (item_tag),
      .item_slot        (item_slot),
      .item_pos         (item_pos),
      .item_fire        (item_fire),
      .item_one_byte    (item_one_byte),
      .item_fanout_rec  (item_fanout_rec),
      .item_fanout_cnt  (item_fanout_cnt),
      .progress_valid   (progress_valid),
      .progress_entry   (progress_entry),
      .progress_end     (progress_end),
      .progress_last    (progress_last),
      .approx_take_valid(approx_take_valid),
      .approx_take_entry(approx_take_entry),
      .approx_take_scan (approx_take_scan),
      .approx_take_last (approx_take_last),
      .approx_cand_valid(approx_cand_valid),
      .approx_cand_ready(approx_cand_ready),
      .approx_cand      (approx_cand),
      .approx_watermark (approx_watermark),
      .approx_early_watermark(approx_early_watermark),
      .cand_valid       (lane_verify_cand_valid),
      .cand_ready       (verify_lane_cand_ready),
      .cand             (lane_verify_cand),
      .watermark        (lane_verify_watermark),
      .entry_done       (merge_done),
      .merge_busy       (merge_busy)
  );

  // Job end, context save and result
  ppk_lane_save u_save (
      .clk            (clk),
      .rst_n          (rst_n),
      .generation     (csr_all_cfg.generation),
      .start_valid    (save_valid),
      .start_ready    (save_ready),
      .job_tag        (save_tag),
      .job_flow_id    (save_flow_id),
      .job_slot       (save_slot),
      .job_epoch      (save_epoch),
      .job_kind       (save_kind),
      .job_status     (save_status),
      .job_next_offset(save_next_offset),
      .job_last_offset(save_last_offset),
      .job_loss_valid (save_loss_valid),
      .job_loss_offset(save_loss_offset),
      .job_bytes      (save_bytes),
      .job_mismatch   (save_mismatch),
      .job_fits       (save_fits),
      .job_tail       (save_tail[save_entry]),
      .job_tail_len   (save_tail_len[save_entry]),
      .streaming      (save_streaming),
      .busy           (save_busy),
      .track_req_valid(lane_track_save_req_valid),
      .track_req_ready(track_lane_save_req_ready),
      .track_req_tag  (lane_track_save_tag),
      .track_valid    (track_lane_save_valid),
      .track_ready    (lane_track_save_ready),
      .track_beat     (track_lane_save),
      .track_count    (track_lane_save_count),
      .track_decided  (track_lane_save_decided),
      .track_dropped  (track_lane_save_dropped),
      .ctx_req_valid  (lane_ctx_save_req_valid),
      .ctx_req_ready  (ctx_lane_save_req_ready),
      .ctx_req        (lane_ctx_save_req),
      .ctx_valid      (lane_ctx_save_valid),
      .ctx_ready      (ctx_lane_save_ready),
      .ctx_beat       (lane_ctx_save),
      .ctx_done       (ctx_lane_save_done),
      .result_valid   (lane_result_done_valid),
      .result_ready   (result_lane_done_ready),
      .result         (lane_result_done),
      .saved_valid    (lane_result_saved_valid),
      .saved_tag      (lane_result_saved_tag)
  );

  // Performance
  assign lane_csr_bytes = perf_bytes;
  assign lane_csr_idle  = queue_idle && !save_busy && !pipe_busy && !merge_busy &&
                          !lane_rsm_fill_req_valid;

endmodule
