// Lane decode and prefilter pipeline

module ppk_lane_scan
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table writes
    input logic          table_wr_valid,
    input ppk_table_wr_t table_wr,

    // Presented bytes
    input  logic                       beat_valid,
    output logic                       beat_ready,
    input  logic                       beat_entry,
    input  logic [     TAG_W-1:0]      beat_tag,
    input  logic [    SLOT_W-1:0]      beat_slot,
    input  logic                       beat_bank,
    input  logic [     POS_W-1:0]      beat_pos,
    input  logic [           2:0]      beat_count,
    input  logic [LANE_BYTES-1:0][7:0] beat_bytes,
    input  logic                       beat_first,
    input  logic                       beat_replay,
    input  logic                       beat_last,

    // Tail folding
    input  logic                       fold_bank,
    input  logic [LANE_BYTES-1:0][7:0] fold_bytes,
    output logic [LANE_BYTES-1:0][7:0] fold_folded,

    // History writes from the decode stage
    output logic                       hist_write_valid,
    output logic                       hist_write_entry,
    output logic                       hist_write_first,
    output logic                       hist_write_replay,
    output logic                       hist_write_last,
    output logic [           2:0]      hist_write_count,
    output logic [LANE_BYTES-1:0][7:0] hist_write_bytes,
    output logic [LANE_BYTES-1:0][7:0] hist_write_folded,
    input  logic                       hist_write_allowed,

    // Class beats for the tracker
    input  logic            track_job_sent,
    output logic            class_valid,
    input  logic            class_ready,
    output ppk_class_beat_t class_beat,

    // Approximate matcher feed
    output logic                       approx_valid,
    input  logic                       approx_ready,
    output logic [     TAG_W-1:0]      approx_tag,
    output logic [    SLOT_W-1:0]      approx_slot,
    output logic [     POS_W-1:0]      approx_pos,
    output logic [LANE_BYTES-1:0]      approx_byte_valid,
    output logic [LANE_BYTES-1:0][7:0] approx_bytes,
    output logic [LANE_BYTES-1:0][7:0] approx_folded,
    output logic                       approx_restart,
    output logic                       approx_replay,
    output logic                       approx_bank,
    output logic                       approx_take_valid,
    output logic                       approx_take_entry,
    output logic                       approx_take_scan,
    output logic                       approx_take_last,

    // Candidate groups, one per beat with an item
    output logic                                    item_valid,
    input  logic                                    item_ready,
    output logic                                    item_tail,
    output logic                                    item_entry,
    output logic [     TAG_W-1:0]                   item_tag,
    output logic [    SLOT_W-1:0]                   item_slot,
    output logic [     POS_W-1:0]                   item_pos,
    output logic [LANE_BYTES-1:0][     BUCKETS-1:0] item_fire,
    output logic [LANE_BYTES-1:0]                   item_one_byte,
    output logic [LANE_BYTES-1:0][       REC_W-1:0] item_fanout_rec,
    output logic [LANE_BYTES-1:0][FANOUT_CNT_W-1:0] item_fanout_cnt,

    // Scan progress past the prefilter
    output logic              progress_valid,
    output logic              progress_entry,
    output logic [MARK_W-1:0] progress_end,
    output logic              progress_last,

    output logic pipe_busy,

    // Hold causes for the lane state
    output logic hold_verifier,
    output logic hold_history,
    output logic hold_tracker
);

  // Hold the beats scanned while the mark reaches the tracker (about six) and while the
  // verifier checks a candidate (about 21 cycles). Past 22 beats behind the tracker, a job
  // start can reach the history window's limit behind the previous job's mark and stall there.
  localparam int unsigned CLASS_FIFO_DEPTH = 48;
  localparam int unsigned APPROX_FIFO_DEPTH = 4;
  localparam int unsigned POSITION_W = $clog2(LANE_BYTES);

  typedef struct packed {
    logic                       entry;
    logic [TAG_W-1:0]           tag;
    logic [SLOT_W-1:0]          slot;
    logic                       bank;
    logic [POS_W-1:0]           pos;
    logic [2:0]                 count;
    logic [LANE_BYTES-1:0][7:0] bytes;
    logic                       first;
    logic                       replay;
    logic                       last;
  } ppk_scan_beat_t;

  typedef struct packed {
    logic                       entry;
    logic [TAG_W-1:0]           tag;
    logic [SLOT_W-1:0]          slot;
    logic                       bank;
    logic [POS_W-1:0]           pos;
    logic [2:0]                 count;
    logic [LANE_BYTES-1:0][7:0] bytes;
    logic [LANE_BYTES-1:0][7:0] folded;
    logic                       restart;
    logic                       replay;
    logic                       last;
  } ppk_approx_beat_t;

  typedef struct packed {
    logic            first;
    ppk_class_beat_t beat;
  } ppk_class_item_t;

  ppk_scan_beat_t                                       beat_in;
  ppk_scan_beat_t                                       decode_q;
  logic                                                 decode_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The shift stage needs only part of the beat
  ppk_scan_beat_t                                       shift_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 shift_valid_q;
  logic              [LANE_BYTES-1:0]                   shift_one_byte_q;
  logic              [LANE_BYTES-1:0][       REC_W-1:0] shift_rec_q;
  logic              [LANE_BYTES-1:0][FANOUT_CNT_W-1:0] shift_cnt_q;

  logic                                                 advance;
  logic                                                 decode_blocked;
  logic                                                 prefilter_blocked;
  ppk_decode_entry_t [LANE_BYTES-1:0]                   decode_entry;
  logic              [LANE_BYTES-1:0][             7:0] folded;
  logic              [LANE_BYTES-1:0][     CLASSES-1:0] decode_classes;
  logic              [LANE_BYTES-1:0][       REC_W-1:0] decode_rec;
  logic              [LANE_BYTES-1:0][FANOUT_CNT_W-1:0] decode_cnt;
  logic              [LANE_BYTES-1:0][             7:0] mask_index;
  logic              [           7:0]                   previous_folded_q;
  logic              [LANE_BYTES-1:0]                   byte_valid;
  logic              [LANE_BYTES-1:0]                   one_byte;
  logic              [LANE_BYTES-1:0][     BUCKETS-1:0] fire;

  logic                                                 class_push;
  logic                                                 class_push_ready;
  logic                                                 class_first_q;
  ppk_class_item_t                                      class_in;
  ppk_class_item_t                                      class_out;
  logic                                                 class_out_valid;
  logic                                                 class_pop;
  logic              [           1:0]                   job_tokens_q;

  logic                                                 approx_push;
  logic                                                 approx_push_ready;
  ppk_approx_beat_t                                     approx_in;
  ppk_approx_beat_t                                     approx_out;
  logic                                                 approx_out_valid;
  logic                                                 approx_pop;
  logic                                                 approx_bank_q;

  logic                                                 decode_stall;
  logic                                                 shift_stall;
  logic                                                 shift_has_item;

  // Valid byte mask of the decode stage
  always_comb begin
    for (int position = 0; position < LANE_BYTES; position++) begin
      byte_valid[position] = (3'(position) < decode_q.count);
    end
  end

  always_comb begin
    beat_in.entry = beat_entry;
    beat_in.tag = beat_tag;
    beat_in.slot = beat_slot;
    beat_in.bank = beat_bank;
    beat_in.pos = beat_pos;
    beat_in.count = beat_count;
    beat_in.bytes = beat_bytes;
    beat_in.first = beat_first;
    beat_in.replay = beat_replay;
    beat_in.last = beat_last;
  end

  // Decode
  ppk_decode u_decode (
      .clk           (clk),
      .table_wr_valid(table_wr_valid),
      .table_wr      (table_wr),
      .lookup_enable (advance && beat_valid),
      .lookup_bank   (beat_bank),
      .lookup_bytes  (beat_bytes),
      .lookup_blocked(decode_blocked),
      .lookup_entry  (decode_entry),
      .fold_bank     (fold_bank),
      .fold_bytes    (fold_bytes),
      .fold_folded   (fold_folded)
  );

  // Split the entries
  for (genvar position = 0; position < LANE_BYTES; position++) begin : g_entry
    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved fields of the entry
    ppk_decode_entry_t entry;
    /* verilator lint_on UNUSEDSIGNAL */

    assign entry = decode_entry[position];
    assign folded[position] = entry.folded;
    assign decode_classes[position] = entry.classes;
    assign decode_rec[position] = entry.fanout_rec;
    assign decode_cnt[position] = entry.fanout_cnt;
    assign one_byte[position] = entry.one_byte && byte_valid[position] && !decode_q.replay;
  end

  // Hash each folded pair into a mask index
  always_comb begin
    logic [7:0] previous;
    previous = decode_q.first ? 8'd0 : previous_folded_q;
    for (int position = 0; position < LANE_BYTES; position++) begin
      mask_index[position] = pair_hash(previous, folded[position]);
      previous = folded[position];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_folded_q <= '0;
    end else if (advance && decode_valid_q && (decode_q.count != '0)) begin
      previous_folded_q <= folded[POSITION_W'(decode_q.count-1'b1)];
    end
  end

  // Prefilter
  ppk_prefilter u_prefilter (
      .clk           (clk),
      .rst_n         (rst_n),
      .table_wr_valid(table_wr_valid),
      .table_wr      (table_wr),
      .lookup_enable (advance && decode_valid_q),
      .lookup_bank   (decode_q.bank),
      .lookup_index  (mask_index),
      .lookup_blocked(prefilter_blocked),
      .step_enable   (advance && shift_valid_q),
      .step_restart  (shift_q.first),
      .step_count    (shift_q.count),
      .step_fire     (fire)
  );

  // Stall the whole pipeline when any sink is full
  assign class_push = decode_valid_q && !decode_q.replay;
  assign approx_push = decode_valid_q && ((decode_q.count != '0) || decode_q.last);
  assign decode_stall = decode_valid_q &&
                        ((class_push && !class_push_ready) ||
                         (approx_push && !approx_push_ready) || !hist_write_allowed ||
                         prefilter_blocked);
  assign shift_has_item = !shift_q.replay && ((fire != '0) || (shift_one_byte_q != '0));
  assign shift_stall = shift_valid_q && shift_has_item && !item_ready;
  assign advance = !decode_stall && !shift_stall && !(beat_valid && decode_blocked);
  assign beat_ready = advance;

  // Name each sink that holds the pipeline, for the lane state only
  assign hold_verifier = shift_stall || (decode_valid_q && approx_push && !approx_push_ready);
  assign hold_history = decode_valid_q && !hist_write_allowed;
  assign hold_tracker = decode_valid_q && class_push && !class_push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
      shift_valid_q <= 1'b0;
      decode_q <= '0;
      shift_q <= '0;
      shift_one_byte_q <= '0;
      shift_rec_q <= '0;
      shift_cnt_q <= '0;
    end else if (advance) begin
      decode_valid_q <= beat_valid;
      shift_valid_q  <= decode_valid_q;
      if (beat_valid) begin
        decode_q <= beat_in;
      end
      if (decode_valid_q) begin
        shift_q <= decode_q;
        shift_one_byte_q <= one_byte;
        shift_rec_q <= decode_rec;
        shift_cnt_q <= decode_cnt;
      end
    end
  end

  // History writes
  assign hist_write_valid  = advance && decode_valid_q;
  assign hist_write_entry  = decode_q.entry;
  assign hist_write_first  = decode_q.first;
  assign hist_write_replay = decode_q.replay;
  assign hist_write_last   = decode_q.last;
  assign hist_write_count  = decode_q.count;
  assign hist_write_bytes  = decode_q.bytes;
  assign hist_write_folded = folded;

  // Class beats, the first of each job held until its job beat has gone
  always_comb begin
    class_in.first = decode_q.first || class_first_q;
    class_in.beat.tag = decode_q.tag;
    class_in.beat.pos = decode_q.pos;
    class_in.beat.valid = byte_valid;
    class_in.beat.last = decode_q.last;
    class_in.beat.classes = decode_classes;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_first_q <= 1'b0;
    end else if (advance && decode_valid_q) begin
      class_first_q <= decode_q.replay && (decode_q.first || class_first_q);
    end
  end

  ppk_fifo #(
      .WIDTH($bits(ppk_class_item_t)),
      .DEPTH(CLASS_FIFO_DEPTH)
  ) u_class_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (class_push && advance),
      .in_ready (class_push_ready),
      .in_data  (class_in),
      .out_valid(class_out_valid),
      .out_ready(class_pop),
      .out_data (class_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready is enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign class_valid = class_out_valid && (!class_out.first || (job_tokens_q != '0));
  assign class_beat  = class_out.beat;
  assign class_pop   = class_valid && class_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_tokens_q <= '0;
    end else begin
      job_tokens_q <= job_tokens_q + 2'(track_job_sent) - 2'(class_pop && class_out.first);
    end
  end

  // Approximate matcher feed, empty final beats only close the job
  always_comb begin
    approx_in.entry = decode_q.entry;
    approx_in.tag = decode_q.tag;
    approx_in.slot = decode_q.slot;
    approx_in.bank = decode_q.bank;
    approx_in.pos = decode_q.pos;
    approx_in.count = decode_q.count;
    approx_in.bytes = decode_q.bytes;
    approx_in.folded = folded;
    approx_in.restart = decode_q.first;
    approx_in.replay = decode_q.replay;
    approx_in.last = decode_q.last;
  end

  ppk_fifo #(
      .WIDTH($bits(ppk_approx_beat_t)),
      .DEPTH(APPROX_FIFO_DEPTH)
  ) u_approx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (approx_push && advance),
      .in_ready (approx_push_ready),
      .in_data  (approx_in),
      .out_valid(approx_out_valid),
      .out_ready(approx_pop),
      .out_data (approx_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready is enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign approx_valid = approx_out_valid && (approx_out.count != '0);
  assign approx_pop = approx_out_valid && ((approx_out.count == '0) || approx_ready);
  assign approx_tag = approx_out.tag;
  assign approx_slot = approx_out.slot;
  assign approx_pos = approx_out.pos;
  assign approx_bytes = approx_out.bytes;
  assign approx_folded = approx_out.folded;
  assign approx_restart = approx_out.restart;
  assign approx_replay = approx_out.replay;

  always_comb begin
    for (int position = 0; position < LANE_BYTES; position++) begin
      approx_byte_valid[position] = (3'(position) < approx_out.count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      approx_bank_q <= 1'b0;
    end else if (approx_out_valid) begin
      approx_bank_q <= approx_out.bank;
    end
  end

  assign approx_bank = approx_out_valid ? approx_out.bank : approx_bank_q;
  assign approx_take_valid = approx_pop;
  assign approx_take_entry = approx_out.entry;
  assign approx_take_scan = !approx_out.replay && (approx_out.count != '0);
  assign approx_take_last = approx_out.last;

  // Candidate group of the shift stage
  assign item_valid = shift_valid_q && shift_has_item && advance;

  // Mark the job's last three beats, which the beat at the input, in the decoder or this one
  // ends
  assign item_tail = shift_q.last || (decode_valid_q && decode_q.last) || (beat_valid && beat_in.last);
  assign item_entry = shift_q.entry;
  assign item_tag = shift_q.tag;
  assign item_slot = shift_q.slot;
  assign item_pos = shift_q.pos;
  assign item_fire = fire;
  assign item_one_byte = shift_one_byte_q;
  assign item_fanout_rec = shift_rec_q;
  assign item_fanout_cnt = shift_cnt_q;

  // Progress of the shift stage
  assign progress_valid = advance && shift_valid_q && !shift_q.replay;
  assign progress_entry = shift_q.entry;
  assign progress_end = {1'b0, shift_q.pos} + MARK_W'(shift_q.count);
  assign progress_last = shift_q.last;

  assign pipe_busy = decode_valid_q || shift_valid_q || class_out_valid || approx_out_valid;

endmodule
