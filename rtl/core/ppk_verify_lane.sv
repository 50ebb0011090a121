// Verifier pipeline of one lane

module ppk_verify_lane
  import ppk_pkg::*;
#(
    parameter int unsigned INDEX_PORTS = 3,
    parameter int unsigned WORD_PORTS = 2,
    parameter int unsigned FANOUT_PORTS = 2,
    localparam int unsigned LIT_PORTS = INDEX_PORTS + WORD_PORTS
) (
    input logic clk,
    input logic rst_n,

    input ppk_slot_layout_t [SLOTS-1:0] rsm_verify_layout,

    // Lane items
    input  logic           lane_verify_cand_valid,
    output logic           verify_lane_cand_ready,
    input  ppk_cand_t      lane_verify_cand,
    input  ppk_watermark_t lane_verify_watermark,

    // History window
    output logic                    verify_lane_hist_valid,
    output logic [       POS_W-1:0] verify_lane_hist_pos,
    input  logic [TAIL_BYTES*8-1:0] lane_verify_hist_data,
    input  logic [TAIL_BYTES*8-1:0] lane_verify_hist_folded,
    input  logic [   LIT_LEN_W-1:0] lane_verify_hist_len,
    output logic                    verify_lane_hold_valid,
    output logic [       POS_W-1:0] verify_lane_hold_pos,

    // Literal store ports, index rows first
    output logic [LIT_PORTS-1:0]                 lit_req_valid,
    output logic [LIT_PORTS-1:0][LIT_ADDR_W-1:0] lit_req_addr,
    output logic [LIT_PORTS-1:0][STORE_BANKS-1:0] lit_req_bank,
    input  logic [LIT_PORTS-1:0]                 lit_req_grant,
    input  logic [LIT_PORTS-1:0][    WORD_W-1:0] lit_resp_data,

    // Rule store ports
    output logic [FANOUT_PORTS-1:0]                  rule_req_valid,
    output logic [FANOUT_PORTS-1:0][RULE_ADDR_W-1:0] rule_req_addr,
    output logic [FANOUT_PORTS-1:0][STORE_BANKS-1:0] rule_req_bank,
    input  logic [FANOUT_PORTS-1:0]                  rule_req_grant,
    input  logic [FANOUT_PORTS-1:0][     WORD_W-1:0] rule_resp_data,

    // Tracker
    output logic           [EVENTS_PER_CYCLE-1:0] verify_track_event_valid,
    input  logic                                  track_verify_event_ready,
    output ppk_event_t     [EVENTS_PER_CYCLE-1:0] verify_track_event,
    output ppk_watermark_t                        verify_track_watermark,
    output logic                                  verify_lane_event_wait,

    // Status
    output logic       verify_csr_candidate,
    output logic       verify_csr_confirm,
    output logic [2:0] verify_csr_events,
    output logic       verify_lane_idle
);

  localparam int unsigned WINDOWS = 8;
  localparam int unsigned WIN_W = $clog2(WINDOWS);
  localparam int unsigned WIN_COUNT_W = $clog2(WINDOWS + 1);
  localparam int unsigned CLASSES_LEN = 3;
  localparam int unsigned ROW_ENTRIES = INDEX_ENTRIES_PER_ROW;
  localparam int unsigned HITS = CLASSES_LEN * 2 * ROW_ENTRIES;
  localparam int unsigned HIT_W = $clog2(HITS);
  localparam int unsigned WORDS = 3;
  localparam int unsigned FLIGHT = 32;
  localparam int unsigned ROW_W = $clog2(MAX_INDEX_ROWS);

  typedef struct packed {
    logic [31:0]            key;
    logic [LIT_ADDR_W-1:0]  lit_base;
    logic [3:0]             index_rows_log2;
    logic [RULE_ADDR_W-1:0] rule_base;
    logic [STORE_BLOCK_W-1:0] lit_blocks;
  } layout_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [SLOT_W-1:0]       slot;
    logic [POS_W-1:0]        pos;
    logic                    prefilter;
    logic [REC_W-1:0]        fanout_rec;
    logic [FANOUT_CNT_W-1:0] fanout_cnt;
    logic [LIT_LEN_W-1:0]    lit_len;
    logic [2:0]              len_mask;
    logic [CLASSES_LEN-1:0]  fired;
    logic [CLASSES_LEN-1:0]  second;
    logic [WIN_W-1:0]        window;
    logic [LIT_ADDR_W-1:0]   lit_base;
    logic [RULE_ADDR_W-1:0]  rule_base;
    logic [31:0]             raw_tail;
    logic [31:0]             fold_tail;
  } lookup_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [SLOT_W-1:0]       slot;
    logic [POS_W-1:0]        pos;
    logic                    direct;
    logic                    lookup;
    logic                    last;
    logic                    window_free;
    logic [WIN_W-1:0]        window;
    logic [RULE_ADDR_W-1:0]  rule_base;
    logic [REC_W-1:0]        rec;
    logic [FANOUT_CNT_W-1:0] cnt;
    logic [LIT_LEN_W-1:0]    lit_len;
    logic [2:0]              len_mask;
    logic                    nocase;
    logic                    long_literal;
    logic [1:0]              offset;
  } hit_t;

  // Intake stages
  logic                                                 accept;
  logic                                                 s1_valid_q;
  ppk_cand_t                                            s1_cand_q;
  layout_t                                              s1_layout_q;
  logic             [        WIN_W-1:0]                 s1_window_q;
  logic                                                 s1_move;
  logic                                                 s1_free;
  logic                                                 s2_valid_q;
  ppk_cand_t                                            s2_cand_q;
  layout_t                                              s2_layout_q;
  logic             [        WIN_W-1:0]                 s2_window_q;
  logic                                                 s2_arrive_q;
  logic             [             31:0]                 s2_raw_q;
  logic             [             31:0]                 s2_fold_q;
  logic             [             31:0]                 s2_raw;
  logic             [             31:0]                 s2_fold;
  logic                                                 s2_move;
  logic                                                 s2_free;
  logic                                                 s3_valid_q;
  ppk_cand_t                                            s3_cand_q;
  layout_t                                              s3_layout_q;
  logic             [        WIN_W-1:0]                 s3_window_q;
  logic             [             31:0]                 s3_raw_q;
  logic             [             31:0]                 s3_fold_q;
  logic                                                 s3_move;
  logic                                                 s3_free;

  // History windows of candidates in flight
  logic             [ TAIL_BYTES*8-1:0]                 window_raw_q       [WINDOWS];
  logic             [ TAIL_BYTES*8-1:0]                 window_fold_q      [WINDOWS];
  logic             [    LIT_LEN_W-1:0]                 window_len_q       [WINDOWS];
  logic             [        WIN_W-1:0]                 window_head_q;
  logic             [        WIN_W-1:0]                 window_tail_q;
  logic             [  WIN_COUNT_W-1:0]                 window_count_q;
  logic                                                 window_alloc;
  logic                                                 window_release;

  // Index read step
  lookup_t                                              index_in_meta;
  logic                                                 index_in_ready;
  logic             [2*CLASSES_LEN-1:0]                 index_in_req_valid;
  logic             [2*CLASSES_LEN-1:0][LIT_ADDR_W-1:0] index_in_req_addr;
  logic                                                 index_out_valid;
  logic                                                 index_out_ready;
  lookup_t                                              index_out_meta;
  logic             [2*CLASSES_LEN-1:0][    WORD_W-1:0] index_out_data;
  logic                                                 index_idle;

  // Hit walker
  ppk_index_entry_t [         HITS-1:0]                 walk_entries;
  logic             [         HITS-1:0]                 walk_hits;
  logic                                                 walk_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Tails and class flags are spent on the hit mask before this register
  lookup_t                                              walk_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ppk_index_entry_t [         HITS-1:0]                 walk_entries_q;
  logic             [         HITS-1:0]                 walk_hits_q;
  logic             [         HITS-1:0]                 walk_pick;
  logic             [        HIT_W-1:0]                 walk_index;
  logic                                                 walk_last;
  logic                                                 walk_load;
  /* verilator lint_off UNUSEDSIGNAL */
  // Tail and more were used by the tail compare
  ppk_index_entry_t                                     walk_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Literal word read step
  hit_t                                                 word_in_meta;
  logic                                                 word_in_ready;
  logic             [        WORDS-1:0]                 word_in_req_valid;
  logic             [        WORDS-1:0][LIT_ADDR_W-1:0] word_in_req_addr;
  logic                                                 word_out_valid;
  logic                                                 word_out_ready;
  hit_t                                                 word_out_meta;
  logic             [        WORDS-1:0][    WORD_W-1:0] word_out_data;
  logic                                                 word_idle;
  logic             [              1:0]                 word_span;
  logic             [             31:0]                 walk_key_q;
  logic             [STORE_BLOCK_W-1:0]                 walk_lit_blocks_q;
  logic             [             31:0]                 compare_key_q;
  logic             [STORE_BLOCK_W-1:0]                 compare_rule_blocks_q;

  // Literal compare
  logic                                                 compare_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The granule offset was spent on the alignment
  hit_t                                                 compare_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [ TAIL_BYTES*8-1:0]                 compare_bytes_q;
  logic             [ TAIL_BYTES*8-1:0]                 aligned;
  logic             [              6:0]                 shift_bytes;
  logic             [   TAIL_BYTES-1:0]                 byte_match;
  logic                                                 literal_equal;
  logic                                                 confirmed;
  logic                                                 within_history;
  logic                                                 has_records;
  logic                                                 forward;
  logic                                                 compare_done;
  logic                                                 compare_load;

  // Fanout
  logic                                                 fanout_in_ready;
  logic                                                 fanout_retire;
  logic                                                 fanout_idle;

  // Progress
  logic                                                 flight_ready;
  logic                                                 flight_valid;
  ppk_watermark_t                                       flight_oldest;
  ppk_watermark_t                                       watermark_q;

  // Lane state
  logic                                                 event_refused;
  logic                                                 event_taken;
  logic                                                 event_refused_q;

  // Take an item when intake and windows have room
  assign s3_move = s3_valid_q && index_in_ready;
  assign s3_free = !s3_valid_q || s3_move;
  assign s2_move = s2_valid_q && s3_free;
  assign s2_free = !s2_valid_q || s2_move;
  assign s1_move = s1_valid_q && s2_free;
  assign s1_free = !s1_valid_q || s1_move;
  assign verify_lane_cand_ready = s1_free && (window_count_q != WIN_COUNT_W'(WINDOWS)) &&
                                  flight_ready;
  assign accept = lane_verify_cand_valid && verify_lane_cand_ready;
  assign window_alloc = accept && (lane_verify_cand.kind == CAND_PREFILTER);

  // Read history as the candidate enters the second stage
  assign verify_lane_hist_valid = s1_move && (s1_cand_q.kind == CAND_PREFILTER);
  assign verify_lane_hist_pos = s1_cand_q.pos;
  assign verify_lane_hold_valid = s1_valid_q || s2_valid_q;
  assign verify_lane_hold_pos = s2_valid_q ? s2_cand_q.pos : s1_cand_q.pos;

  assign s2_raw = s2_arrive_q ? lane_verify_hist_data[TAIL_BYTES*8-1-:32] : s2_raw_q;
  assign s2_fold = s2_arrive_q ? lane_verify_hist_folded[TAIL_BYTES*8-1-:32] : s2_fold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s2_arrive_q <= 1'b0;
      s3_valid_q  <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid_q <= accept;
      end
      if (s2_free) begin
        s2_valid_q <= s1_move;
      end
      s2_arrive_q <= verify_lane_hist_valid;
      if (s3_free) begin
        s3_valid_q <= s2_move;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_cand_q <= lane_verify_cand;
      s1_window_q <= window_tail_q;
      s1_layout_q.key <= rsm_verify_layout[lane_verify_cand.slot].key;
      s1_layout_q.lit_base <= rsm_verify_layout[lane_verify_cand.slot].lit_base;
      s1_layout_q.index_rows_log2 <= rsm_verify_layout[lane_verify_cand.slot].index_rows_log2;
      s1_layout_q.rule_base <= rsm_verify_layout[lane_verify_cand.slot].rule_base;
      s1_layout_q.lit_blocks <= rsm_verify_layout[lane_verify_cand.slot].lit_blocks;
    end
    if (s1_move) begin
      s2_cand_q   <= s1_cand_q;
      s2_window_q <= s1_window_q;
      s2_layout_q <= s1_layout_q;
    end
    if (s2_arrive_q) begin
      s2_raw_q  <= s2_raw;
      s2_fold_q <= s2_fold;
    end
    if (s2_move) begin
      s3_cand_q <= s2_cand_q;
      s3_window_q <= s2_window_q;
      s3_layout_q <= s2_layout_q;
      s3_raw_q <= s2_raw;
      s3_fold_q <= s2_fold;
    end
  end

  // Keep the window until the candidate leaves the compare stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_head_q  <= '0;
      window_tail_q  <= '0;
      window_count_q <= '0;
    end else begin
      if (window_alloc) begin
        window_tail_q <= window_tail_q + 1'b1;
      end
      if (window_release) begin
        window_head_q <= window_head_q + 1'b1;
      end
      if (window_alloc != window_release) begin
        window_count_q <= window_alloc ? window_count_q + 1'b1 : window_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_arrive_q) begin
      window_raw_q[s2_window_q]  <= lane_verify_hist_data;
      window_fold_q[s2_window_q] <= lane_verify_hist_folded;
      window_len_q[s2_window_q]  <= lane_verify_hist_len;
    end
  end

  // Hash the folded tail for each fired length class
  always_comb begin
    logic [           31:0] value;
    logic [      ROW_W-1:0] row_mask;
    logic [      ROW_W-1:0] row;
    logic                   prefilter;
    logic [CLASSES_LEN-1:0] fired;
    logic [CLASSES_LEN-1:0] second;
    prefilter = (s3_cand_q.kind == CAND_PREFILTER);
    row_mask = ~(ROW_W'({ROW_W{1'b1}}) << s3_layout_q.index_rows_log2);
    fired[0] = prefilter && (s3_cand_q.buckets[BUCKET_LEN3_LO-1:BUCKET_LEN2_LO] != '0);
    fired[1] = prefilter && (s3_cand_q.buckets[BUCKET_LONG_LO-1:BUCKET_LEN3_LO] != '0);
    fired[2] = prefilter && (s3_cand_q.buckets[BUCKETS-1:BUCKET_LONG_LO] != '0);
    second = fired & {CLASSES_LEN{row_mask != '0}};
    index_in_meta.tag = s3_cand_q.tag;
    index_in_meta.slot = s3_cand_q.slot;
    index_in_meta.pos = s3_cand_q.pos;
    index_in_meta.prefilter = prefilter;
    index_in_meta.fanout_rec = s3_cand_q.fanout_rec;
    index_in_meta.fanout_cnt = s3_cand_q.fanout_cnt;
    index_in_meta.lit_len = s3_cand_q.lit_len;
    index_in_meta.len_mask = s3_cand_q.len_mask;
    index_in_meta.fired = fired;
    index_in_meta.second = second;
    index_in_meta.window = s3_window_q;
    index_in_meta.lit_base = s3_layout_q.lit_base;
    index_in_meta.rule_base = s3_layout_q.rule_base;
    index_in_meta.raw_tail = s3_raw_q;
    index_in_meta.fold_tail = s3_fold_q;
    for (int length_class = 0; length_class < CLASSES_LEN; length_class++) begin
      value = {s3_fold_q[7:0], s3_fold_q[15:8], s3_fold_q[23:16], s3_fold_q[31:24]};
      if (length_class == 0) begin
        value[31:16] = '0;
      end else if (length_class == 1) begin
        value[31:24] = '0;
      end
      row = ROW_W'(index_hash(value, 2'(length_class), s3_layout_q.key)) & row_mask;
      index_in_req_valid[length_class] = fired[length_class];
      index_in_req_valid[CLASSES_LEN+length_class] = second[length_class];
      index_in_req_addr[length_class] = s3_layout_q.lit_base + LIT_ADDR_W'(
          store_place(RULE_ADDR_W'(row), s3_layout_q.lit_blocks, s3_layout_q.key));
      index_in_req_addr[CLASSES_LEN+length_class] = s3_layout_q.lit_base + LIT_ADDR_W'(
          store_place(RULE_ADDR_W'(ROW_W'(row + 1'b1) & row_mask), s3_layout_q.lit_blocks,
                      s3_layout_q.key));
    end
  end

  ppk_verify_read #(
      .PORTS  (INDEX_PORTS),
      .REQS   (2 * CLASSES_LEN),
      .META_W ($bits(lookup_t)),
      .ADDR_W (LIT_ADDR_W),
      .ENTRIES(4)
  ) u_index (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (s3_valid_q),
      .in_ready      (index_in_ready),
      .in_meta       (index_in_meta),
      .in_req_valid  (index_in_req_valid),
      .in_req_addr   (index_in_req_addr),
      .port_req_valid(lit_req_valid[INDEX_PORTS-1:0]),
      .port_req_addr (lit_req_addr[INDEX_PORTS-1:0]),
      .port_req_bank (lit_req_bank[INDEX_PORTS-1:0]),
      .port_req_grant(lit_req_grant[INDEX_PORTS-1:0]),
      .port_resp_data(lit_resp_data[INDEX_PORTS-1:0]),
      .out_valid     (index_out_valid),
      .out_ready     (index_out_ready),
      .out_meta      (index_out_meta),
      .out_data      (index_out_data),
      .idle          (index_idle)
  );

  // Compare entry tails of the matching length class, entries in row-read order
  assign walk_entries = index_out_data;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Granule and fanout fields are read again by the walker
    ppk_index_entry_t                   entry_value;
    ppk_index_entry_t                   first_entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                               use_entry;
    logic             [           23:0] tail_bytes;
    logic             [CLASSES_LEN-1:0] fired;
    logic             [CLASSES_LEN-1:0] second;
    fired  = index_out_meta.fired;
    second = index_out_meta.second;
    for (int hit = 0; hit < HITS; hit++) begin
      entry_value = walk_entries[hit];
      tail_bytes = entry_value.nocase ? index_out_meta.fold_tail[31:8] :
                                        index_out_meta.raw_tail[31:8];
      first_entry = walk_entries[((hit/ROW_ENTRIES)%CLASSES_LEN)*ROW_ENTRIES];
      if (hit < CLASSES_LEN * ROW_ENTRIES) begin
        use_entry = fired[(hit/ROW_ENTRIES)%CLASSES_LEN];
      end else begin
        use_entry = second[(hit/ROW_ENTRIES)%CLASSES_LEN] && first_entry.more;
      end
      if (((hit / ROW_ENTRIES) % CLASSES_LEN) == 0) begin
        use_entry = use_entry && (entry_value.len_m1 == 6'd1);
      end else if (((hit / ROW_ENTRIES) % CLASSES_LEN) == 1) begin
        use_entry = use_entry && (entry_value.len_m1 == 6'd2) &&
                    (entry_value.tail[23:16] == tail_bytes[7:0]);
      end else begin
        use_entry = use_entry && (entry_value.len_m1 >= 6'd3) &&
                    (entry_value.tail[23:16] == tail_bytes[7:0]);
      end
      walk_hits[hit] = use_entry && (entry_value.tail[7:0] == tail_bytes[23:16]) &&
                       (entry_value.tail[15:8] == tail_bytes[15:8]);
    end
  end

  // Walk the hits of one candidate, one a cycle
  always_comb begin
    walk_pick  = walk_hits_q & (~walk_hits_q + 1'b1);
    walk_index = '0;
    for (int hit = 0; hit < HITS; hit++) begin
      if (walk_pick[hit]) begin
        walk_index = HIT_W'(hit);
      end
    end
    walk_last  = ((walk_hits_q & ~walk_pick) == '0);
    walk_entry = walk_entries_q[walk_index];
  end

  assign walk_load = !walk_valid_q || (walk_last && word_in_ready);
  assign index_out_ready = walk_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_hits_q  <= '0;
    end else if (walk_load) begin
      walk_valid_q <= index_out_valid;
      walk_hits_q  <= walk_hits;
    end else if (word_in_ready) begin
      walk_hits_q <= walk_hits_q & ~walk_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load && index_out_valid) begin
      walk_meta_q <= index_out_meta;
      walk_entries_q <= walk_entries;
      walk_key_q <= rsm_verify_layout[index_out_meta.slot].key;
      walk_lit_blocks_q <= rsm_verify_layout[index_out_meta.slot].lit_blocks;
    end
  end

  // Build the literal read for the picked hit
  always_comb begin
    logic hit_present;
    hit_present = walk_meta_q.prefilter && (walk_hits_q != '0);
    word_in_meta.tag = walk_meta_q.tag;
    word_in_meta.slot = walk_meta_q.slot;
    word_in_meta.pos = walk_meta_q.pos;
    word_in_meta.direct = !walk_meta_q.prefilter;
    word_in_meta.lookup = hit_present;
    word_in_meta.last = walk_last;
    word_in_meta.window_free = walk_meta_q.prefilter;
    word_in_meta.window = walk_meta_q.window;
    word_in_meta.rule_base = walk_meta_q.rule_base;
    word_in_meta.nocase = walk_entry.nocase;
    word_in_meta.long_literal = hit_present && (walk_entry.len_m1 >= 6'd3);
    word_in_meta.offset = walk_entry.granule[1:0];
    if (walk_meta_q.prefilter) begin
      word_in_meta.rec = REC_W'(walk_entry.fanout_rec);
      word_in_meta.cnt = FANOUT_CNT_W'(walk_entry.fanout_cnt_m1) + 1'b1;
      word_in_meta.lit_len = LIT_LEN_W'(walk_entry.len_m1) + 1'b1;
      word_in_meta.len_mask = 3'b010;
    end else begin
      word_in_meta.rec = walk_meta_q.fanout_rec;
      word_in_meta.cnt = walk_meta_q.fanout_cnt;
      word_in_meta.lit_len = walk_meta_q.lit_len;
      word_in_meta.len_mask = walk_meta_q.len_mask;
    end
    word_span = 2'((7'({walk_entry.granule[1:0], 3'b000}) + 7'(walk_entry.len_m1)) >> 5);
    for (int word = 0; word < WORDS; word++) begin
      word_in_req_valid[word] = word_in_meta.long_literal && (2'(word) <= word_span);
      word_in_req_addr[word] = walk_meta_q.lit_base + LIT_ADDR_W'(store_place(
          RULE_ADDR_W'(LIT_ADDR_W'(walk_entry.granule >> 2) + LIT_ADDR_W'(word)),
          walk_lit_blocks_q, walk_key_q));
    end
  end

  ppk_verify_read #(
      .PORTS  (WORD_PORTS),
      .REQS   (WORDS),
      .META_W ($bits(hit_t)),
      .ADDR_W (LIT_ADDR_W),
      .ENTRIES(4)
  ) u_word (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (walk_valid_q),
      .in_ready      (word_in_ready),
      .in_meta       (word_in_meta),
      .in_req_valid  (word_in_req_valid),
      .in_req_addr   (word_in_req_addr),
      .port_req_valid(lit_req_valid[LIT_PORTS-1:INDEX_PORTS]),
      .port_req_addr (lit_req_addr[LIT_PORTS-1:INDEX_PORTS]),
      .port_req_bank (lit_req_bank[LIT_PORTS-1:INDEX_PORTS]),
      .port_req_grant(lit_req_grant[LIT_PORTS-1:INDEX_PORTS]),
      .port_resp_data(lit_resp_data[LIT_PORTS-1:INDEX_PORTS]),
      .out_valid     (word_out_valid),
      .out_ready     (word_out_ready),
      .out_meta      (word_out_meta),
      .out_data      (word_out_data),
      .idle          (word_idle)
  );

  // Line the literal bytes up with the window, last byte at byte 63
  assign shift_bytes = 7'({word_out_meta.offset, 3'b000}) + 7'(word_out_meta.lit_len);

  always_comb begin
    logic [(WORDS*WORD_BYTES+TAIL_BYTES)*8-1:0] extended;
    extended = {word_out_data[2], word_out_data[1], word_out_data[0], {(TAIL_BYTES * 8) {1'b0}}};
    aligned  = (TAIL_BYTES * 8)'(extended >> {shift_bytes, 3'b000});
  end

  assign compare_load   = !compare_valid_q || compare_done;
  assign word_out_ready = compare_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else if (compare_load) begin
      compare_valid_q <= word_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_load && word_out_valid) begin
      compare_item_q <= word_out_meta;
      compare_bytes_q <= aligned;
      compare_key_q <= rsm_verify_layout[word_out_meta.slot].key;
      compare_rule_blocks_q <= rsm_verify_layout[word_out_meta.slot].rule_blocks;
    end
  end

  // Compare the literal against raw or folded history
  always_comb begin
    logic [TAIL_BYTES*8-1:0] history;
    history = compare_item_q.nocase ? window_fold_q[compare_item_q.window] :
                                      window_raw_q[compare_item_q.window];
    for (int index = 0; index < TAIL_BYTES; index++) begin
      byte_match[index] = (compare_bytes_q[index*8+:8] == history[index*8+:8]) ||
                          (7'(index) < 7'(TAIL_BYTES) - 7'(compare_item_q.lit_len));
    end
  end

  assign literal_equal = &byte_match;
  // Refuse a literal that reaches back past the flow's restart point, whose bytes read as zero
  assign within_history = (compare_item_q.lit_len <= window_len_q[compare_item_q.window]);
  assign confirmed = compare_item_q.lookup && within_history &&
                     (!compare_item_q.long_literal || literal_equal);
  assign has_records = compare_item_q.direct || confirmed;
  assign forward = has_records || compare_item_q.last;
  assign compare_done = compare_valid_q && (!forward || fanout_in_ready);
  assign window_release = compare_done && compare_item_q.last && compare_item_q.window_free;

  ppk_fanout #(
      .FANOUT_PORTS(FANOUT_PORTS)
  ) u_fanout (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .in_valid                (compare_valid_q && forward),
      .in_ready                (fanout_in_ready),
      .in_tag                  (compare_item_q.tag),
      .in_pos                  (compare_item_q.pos),
      .in_rule_base            (compare_item_q.rule_base),
      .in_rule_blocks          (compare_rule_blocks_q),
      .in_key                  (compare_key_q),
      .in_rec                  (compare_item_q.rec),
      .in_cnt                  (compare_item_q.cnt),
      .in_lit_len              (compare_item_q.lit_len),
      .in_len_mask             (compare_item_q.len_mask),
      .in_has_records          (has_records),
      .in_last                 (compare_item_q.last),
      .rule_req_valid          (rule_req_valid),
      .rule_req_addr           (rule_req_addr),
      .rule_req_bank           (rule_req_bank),
      .rule_req_grant          (rule_req_grant),
      .rule_resp_data          (rule_resp_data),
      .fanout_track_event_valid(verify_track_event_valid),
      .track_fanout_event_ready(track_verify_event_ready),
      .fanout_track_event      (verify_track_event),
      .fanout_lane_retire      (fanout_retire),
      .fanout_csr_events       (verify_csr_events),
      .fanout_idle             (fanout_idle)
  );

  // Keep the position of every item in flight
  ppk_fifo #(
      .WIDTH($bits(ppk_watermark_t)),
      .DEPTH(FLIGHT)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (flight_ready),
      .in_data  ({lane_verify_cand.tag, lane_verify_cand.pos}),
      .out_valid(flight_valid),
      .out_ready(fanout_retire),
      .out_data (flight_oldest),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready is enough
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Pass the lane watermark on, held below the oldest item in flight
  // The mark must follow each retirement, since a tracker whose event FIFO is full above the
  // mark takes no more events and the items behind them could never retire.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark_q <= '0;
    end else if (!flight_valid) begin
      watermark_q <= lane_verify_watermark;
    end else if (flight_oldest.tag == lane_verify_watermark.tag) begin
      watermark_q.tag <= lane_verify_watermark.tag;
      watermark_q.pos <= (flight_oldest.pos < lane_verify_watermark.pos) ?
          flight_oldest.pos : lane_verify_watermark.pos;
    end
  end

  // Pass the lane's mark straight on while nothing is in flight, a cycle sooner than the register
  assign verify_track_watermark = flight_valid ? watermark_q : lane_verify_watermark;

  // Tell the lane when the tracker refuses this lane's events, registered for its state
  // counters. An event taken right after a refusal still counts, so that a tracker freeing
  // one place at a time is seen to hold the lane throughout.
  assign event_refused = (verify_track_event_valid != '0) && !track_verify_event_ready;
  assign event_taken = (verify_track_event_valid != '0) && track_verify_event_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_refused_q <= 1'b0;
      verify_lane_event_wait <= 1'b0;
    end else begin
      event_refused_q <= event_refused;
      verify_lane_event_wait <= event_refused || (event_taken && event_refused_q);
    end
  end

  // Status
  assign verify_csr_candidate = accept;
  assign verify_csr_confirm = compare_done && confirmed;
  assign verify_lane_idle = !flight_valid && index_idle && word_idle && fanout_idle;

endmodule
