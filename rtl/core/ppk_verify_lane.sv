// Verifier pipeline of one lane

module ppk_verify_lane
  import ppk_pkg::*;
#(
    parameter int unsigned INDEX_PORTS = 3,
    parameter int unsigned WORD_PORTS = 2,
    parameter int unsigned FANOUT_PORTS = 3,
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
  localparam int unsigned WORDS = 3;
  localparam int unsigned PAIR = 2;
  localparam int unsigned FLIGHT = 32;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT);
  localparam int unsigned FLIGHT_COUNT_W = $clog2(FLIGHT + 1);
  localparam int unsigned RETIRE_W = $clog2(3 * PAIR + 1);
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

  typedef struct packed {
    lookup_t                           meta;
    logic                              solo;
    logic [HITS-1:0]                   hits;
    ppk_index_entry_t [HITS-1:0]       entries;
    logic [31:0]                       key;
    logic [STORE_BLOCK_W-1:0]          lit_blocks;
  } walk_t;

  typedef struct packed {
    logic [PAIR-1:0] present;
    hit_t [PAIR-1:0] literal;
  } pair_t;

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
  logic             [        WIN_W-1:0]                 window_release;

  // Index row requests, hashed and placed
  logic             [2*CLASSES_LEN-1:0]                  index_req_valid;
  logic             [2*CLASSES_LEN-1:0][ LIT_ADDR_W-1:0] index_req_addr;
  logic             [2*CLASSES_LEN-1:0][STORE_BANKS-1:0] index_req_bank;
  lookup_t                                               index_req_meta;
  logic                                                  s4_valid_q;
  logic                                                  s4_free;
  lookup_t                                               s4_meta_q;
  logic             [2*CLASSES_LEN-1:0]                  s4_req_valid_q;
  logic             [2*CLASSES_LEN-1:0][ LIT_ADDR_W-1:0] s4_req_addr_q;
  logic             [2*CLASSES_LEN-1:0][STORE_BANKS-1:0] s4_req_bank_q;

  // Index read step
  logic                                                  index_in_ready;
  logic                                                  index_out_valid;
  logic                                                  index_out_ready;
  lookup_t                                               index_out_meta;
  logic             [2*CLASSES_LEN-1:0][     WORD_W-1:0] index_out_data;
  logic                                                  index_idle;

  // Hit walker, the two oldest candidates
  ppk_index_entry_t [         HITS-1:0]                  walk_entries;
  logic             [         HITS-1:0]                  walk_hits;
  walk_t                                                 walk_incoming;
  logic             [              1:0]                  walk_valid_q;
  walk_t            [              1:0]                  walk_q;
  logic             [              1:0]                  walk_next_valid;
  walk_t            [              1:0]                  walk_next;
  logic             [         HITS-1:0]                  first_pick;
  logic             [         HITS-1:0]                  second_pick;
  logic             [         HITS-1:0]                  next_pick;
  logic                                                  first_one;
  logic                                                  first_more;
  logic                                                  next_one;
  logic                                                  walk_advance;

  // Literal word read step, two literals an item
  pair_t                                                 word_req_meta;
  logic             [   PAIR*WORDS-1:0]                  word_req_valid;
  logic             [   PAIR*WORDS-1:0][ LIT_ADDR_W-1:0] word_req_addr;
  logic             [   PAIR*WORDS-1:0][STORE_BANKS-1:0] word_req_bank;
  logic                                                  pair_valid_q;
  logic                                                  pair_free;
  pair_t                                                 pair_meta_q;
  logic             [   PAIR*WORDS-1:0]                  pair_req_valid_q;
  logic             [   PAIR*WORDS-1:0][ LIT_ADDR_W-1:0] pair_req_addr_q;
  logic             [   PAIR*WORDS-1:0][STORE_BANKS-1:0] pair_req_bank_q;
  logic                                                  word_in_ready;
  logic                                                  word_out_valid;
  logic                                                  word_out_ready;
  pair_t                                                 word_out_meta;
  logic             [   PAIR*WORDS-1:0][     WORD_W-1:0] word_out_data;
  logic                                                  word_idle;

  // Literal compare
  logic                                                  compare_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The granule offset was spent on the alignment
  pair_t                                                 compare_pair_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [         PAIR-1:0][TAIL_BYTES*8-1:0] compare_bytes_q;
  logic             [         PAIR-1:0][           31:0] compare_key_q;
  logic             [         PAIR-1:0][STORE_BLOCK_W-1:0] compare_rule_blocks_q;
  logic             [         PAIR-1:0][TAIL_BYTES*8-1:0] aligned;
  logic             [         PAIR-1:0][           31:0] layout_key;
  logic             [         PAIR-1:0][STORE_BLOCK_W-1:0] layout_rule_blocks;
  logic             [         PAIR-1:0]                  confirmed;
  logic             [         PAIR-1:0]                  has_records;
  logic             [         PAIR-1:0]                  forward;
  logic             [         PAIR-1:0]                  release_window;
  logic                                                  compare_done;
  logic                                                  compare_load;

  // Fanout
  logic                                                  fanout_in_ready;
  logic             [     RETIRE_W-1:0]                  fanout_retire;
  logic                                                  fanout_idle;
  logic             [         PAIR-1:0][      TAG_W-1:0] fanout_tag;
  logic             [         PAIR-1:0][      POS_W-1:0] fanout_pos;
  logic             [         PAIR-1:0][RULE_ADDR_W-1:0] fanout_rule_base;
  logic             [         PAIR-1:0][      REC_W-1:0] fanout_rec;
  logic             [         PAIR-1:0][FANOUT_CNT_W-1:0] fanout_cnt;
  logic             [         PAIR-1:0][  LIT_LEN_W-1:0] fanout_lit_len;
  logic             [         PAIR-1:0][            2:0] fanout_len_mask;
  logic             [         PAIR-1:0]                  fanout_last;

  // Progress
  ppk_watermark_t                                        flight_q           [FLIGHT];
  logic             [     FLIGHT_W-1:0]                  flight_head_q;
  logic             [     FLIGHT_W-1:0]                  flight_tail_q;
  logic             [FLIGHT_COUNT_W-1:0]                 flight_count_q;
  logic                                                  flight_ready;
  logic                                                  flight_valid;
  ppk_watermark_t                                        flight_oldest;
  ppk_watermark_t                                        watermark_q;

  // Confirmations waiting for the one-bit status port
  logic             [         PAIR-1:0]                  confirm_new_q;
  logic             [             31:0]                  confirm_pending_q;

  // Lane state
  logic                                                  event_refused;
  logic                                                  event_taken;
  logic                                                  event_refused_q;

  // Take an item when intake and windows have room
  assign s3_move = s3_valid_q && s4_free;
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
      window_head_q  <= window_head_q + window_release;
      window_count_q <= window_count_q + WIN_COUNT_W'(window_alloc) - WIN_COUNT_W'(window_release);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_arrive_q) begin
      window_raw_q[s2_window_q]  <= lane_verify_hist_data;
      window_fold_q[s2_window_q] <= lane_verify_hist_folded;
      window_len_q[s2_window_q]  <= lane_verify_hist_len;
    end
  end

  // Hash the folded tail for each fired length class and place the rows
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
    index_req_meta.tag = s3_cand_q.tag;
    index_req_meta.slot = s3_cand_q.slot;
    index_req_meta.pos = s3_cand_q.pos;
    index_req_meta.prefilter = prefilter;
    index_req_meta.fanout_rec = s3_cand_q.fanout_rec;
    index_req_meta.fanout_cnt = s3_cand_q.fanout_cnt;
    index_req_meta.lit_len = s3_cand_q.lit_len;
    index_req_meta.len_mask = s3_cand_q.len_mask;
    index_req_meta.fired = fired;
    index_req_meta.second = second;
    index_req_meta.window = s3_window_q;
    index_req_meta.lit_base = s3_layout_q.lit_base;
    index_req_meta.rule_base = s3_layout_q.rule_base;
    index_req_meta.raw_tail = s3_raw_q;
    index_req_meta.fold_tail = s3_fold_q;
    for (int length_class = 0; length_class < CLASSES_LEN; length_class++) begin
      value = {s3_fold_q[7:0], s3_fold_q[15:8], s3_fold_q[23:16], s3_fold_q[31:24]};
      if (length_class == 0) begin
        value[31:16] = '0;
      end else if (length_class == 1) begin
        value[31:24] = '0;
      end
      row = ROW_W'(index_hash(value, 2'(length_class), s3_layout_q.key)) & row_mask;
      index_req_valid[length_class] = fired[length_class];
      index_req_valid[CLASSES_LEN+length_class] = second[length_class];
      index_req_addr[length_class] = s3_layout_q.lit_base + LIT_ADDR_W'(
          store_place(RULE_ADDR_W'(row), s3_layout_q.lit_blocks, s3_layout_q.key));
      index_req_addr[CLASSES_LEN+length_class] = s3_layout_q.lit_base + LIT_ADDR_W'(
          store_place(RULE_ADDR_W'(ROW_W'(row + 1'b1) & row_mask), s3_layout_q.lit_blocks,
                      s3_layout_q.key));
    end
    for (int req = 0; req < 2 * CLASSES_LEN; req++) begin
      index_req_bank[req] = STORE_BANKS'(1) << store_bank(RULE_ADDR_W'(index_req_addr[req]));
    end
  end

  // Register the placed rows, so that the queue write only packs them
  assign s4_free = !s4_valid_q || index_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (s4_free) begin
      s4_valid_q <= s3_move;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_move) begin
      s4_meta_q      <= index_req_meta;
      s4_req_valid_q <= index_req_valid;
      s4_req_addr_q  <= index_req_addr;
      s4_req_bank_q  <= index_req_bank;
    end
  end

  ppk_verify_read #(
      .PORTS  (INDEX_PORTS),
      .REQS   (2 * CLASSES_LEN),
      .META_W ($bits(lookup_t)),
      .ADDR_W (LIT_ADDR_W),
      .ENTRIES(8)
  ) u_index (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (s4_valid_q),
      .in_ready      (index_in_ready),
      .in_meta       (s4_meta_q),
      .in_req_valid  (s4_req_valid_q),
      .in_req_addr   (s4_req_addr_q),
      .in_req_bank   (s4_req_bank_q),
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
    walk_incoming.meta = index_out_meta;
    walk_incoming.solo = !index_out_meta.prefilter || (walk_hits == '0);
    walk_incoming.hits = walk_hits;
    walk_incoming.entries = walk_entries;
    walk_incoming.key = rsm_verify_layout[index_out_meta.slot].key;
    walk_incoming.lit_blocks = rsm_verify_layout[index_out_meta.slot].lit_blocks;
  end

  // Pick two literals a cycle: the two lowest hits of the oldest candidate, or its last
  // hit and the first literal of the next. A candidate without hits is one literal.
  always_comb begin
    logic [HITS-1:0] rest;
    first_pick  = walk_q[0].hits & (~walk_q[0].hits + 1'b1);
    rest        = walk_q[0].hits & ~first_pick;
    second_pick = rest & (~rest + 1'b1);
    first_one   = walk_q[0].solo || (rest == '0);
    first_more  = !walk_q[0].solo && ((rest & ~second_pick) != '0);
    next_pick   = walk_q[1].hits & (~walk_q[1].hits + 1'b1);
    next_one    = walk_q[1].solo || ((walk_q[1].hits & ~next_pick) == '0);
  end

  assign pair_free = !pair_valid_q || word_in_ready;
  assign walk_advance = walk_valid_q[0] && pair_free;

  // Build each literal of the pair with its word reads placed
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // The tails and class flags were spent on the hit mask
    walk_t            source;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [HITS-1:0]  pick;
    logic             last;
    logic             present;
    logic             hit_present;
    ppk_index_entry_t entry;
    hit_t             item;
    logic [1:0]       span;
    ppk_index_entry_t [HITS-1:0] entries;
    logic [LIT_ADDR_W-1:0] addr;
    logic [PAIR-1:0] presents;
    hit_t [PAIR-1:0] literals;
    for (int slot = 0; slot < PAIR; slot++) begin
      if (slot == 0) begin
        source  = walk_q[0];
        pick    = first_pick;
        last    = first_one;
        present = walk_valid_q[0];
      end else if (!first_one) begin
        source  = walk_q[0];
        pick    = second_pick;
        last    = !first_more;
        present = walk_valid_q[0];
      end else begin
        source  = walk_q[1];
        pick    = next_pick;
        last    = next_one;
        present = walk_valid_q[1];
      end
      entry = '0;
      entries = source.entries;
      for (int hit = 0; hit < HITS; hit++) begin
        if (pick[hit]) begin
          entry = entry | entries[hit];
        end
      end
      hit_present = source.meta.prefilter && !source.solo;
      item.tag = source.meta.tag;
      item.slot = source.meta.slot;
      item.pos = source.meta.pos;
      item.direct = !source.meta.prefilter;
      item.lookup = hit_present;
      item.last = last;
      item.window_free = source.meta.prefilter;
      item.window = source.meta.window;
      item.rule_base = source.meta.rule_base;
      item.nocase = entry.nocase;
      item.long_literal = hit_present && (entry.len_m1 >= 6'd3);
      item.offset = entry.granule[1:0];
      if (source.meta.prefilter) begin
        item.rec = REC_W'(entry.fanout_rec);
        item.cnt = FANOUT_CNT_W'(entry.fanout_cnt_m1) + 1'b1;
        item.lit_len = LIT_LEN_W'(entry.len_m1) + 1'b1;
        item.len_mask = 3'b010;
      end else begin
        item.rec = source.meta.fanout_rec;
        item.cnt = source.meta.fanout_cnt;
        item.lit_len = source.meta.lit_len;
        item.len_mask = source.meta.len_mask;
      end
      presents[slot] = present;
      literals[slot] = item;
      span = 2'((7'({entry.granule[1:0], 3'b000}) + 7'(entry.len_m1)) >> 5);
      for (int word = 0; word < WORDS; word++) begin
        addr = source.meta.lit_base + LIT_ADDR_W'(store_place(
            RULE_ADDR_W'(LIT_ADDR_W'(entry.granule >> 2) + LIT_ADDR_W'(word)), source.lit_blocks,
            source.key));
        word_req_valid[slot*WORDS+word] = present && item.long_literal && (2'(word) <= span);
        word_req_addr[slot*WORDS+word] = addr;
        word_req_bank[slot*WORDS+word] = STORE_BANKS'(1) << store_bank(RULE_ADDR_W'(addr));
      end
    end
    word_req_meta.present = presents;
    word_req_meta.literal = literals;
  end

  // Step the walker: drop what the pair took, keep the oldest first, fill from the index
  always_comb begin
    walk_t [1:0] after;
    logic  [1:0] remains;
    logic  [1:0] count;
    after   = walk_q;
    remains = walk_valid_q;
    if (walk_advance) begin
      if (first_more) begin
        after[0].hits = walk_q[0].hits & ~first_pick & ~second_pick;
      end else begin
        remains[0] = 1'b0;
      end
      if (first_one && walk_valid_q[1]) begin
        if (next_one) begin
          remains[1] = 1'b0;
        end else begin
          after[1].hits = walk_q[1].hits & ~next_pick;
        end
      end
    end
    walk_next = '0;
    walk_next_valid = '0;
    count = '0;
    for (int index = 0; index < 2; index++) begin
      if (remains[index]) begin
        walk_next[count[0]] = after[index];
        walk_next_valid[count[0]] = 1'b1;
        count = count + 1'b1;
      end
    end
    index_out_ready = (count < 2'd2);
    if (index_out_valid && (count < 2'd2)) begin
      walk_next[count[0]] = walk_incoming;
      walk_next_valid[count[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= '0;
    end else begin
      walk_valid_q <= walk_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    walk_q <= walk_next;
  end

  // Register the pair with its placed words ahead of the word queues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else if (pair_free) begin
      pair_valid_q <= walk_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_advance) begin
      pair_meta_q      <= word_req_meta;
      pair_req_valid_q <= word_req_valid;
      pair_req_addr_q  <= word_req_addr;
      pair_req_bank_q  <= word_req_bank;
    end
  end

  ppk_verify_read #(
      .PORTS  (WORD_PORTS),
      .REQS   (PAIR * WORDS),
      .META_W ($bits(pair_t)),
      .ADDR_W (LIT_ADDR_W),
      .ENTRIES(8)
  ) u_word (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (pair_valid_q),
      .in_ready      (word_in_ready),
      .in_meta       (pair_meta_q),
      .in_req_valid  (pair_req_valid_q),
      .in_req_addr   (pair_req_addr_q),
      .in_req_bank   (pair_req_bank_q),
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

  // Line each literal's bytes up with the window, last byte at byte 63
  always_comb begin
    logic [(WORDS*WORD_BYTES+TAIL_BYTES)*8-1:0] extended;
    logic [6:0] shift_bytes;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the granule offset and length place the bytes
    hit_t [PAIR-1:0] literals;
    hit_t item;
    /* verilator lint_on UNUSEDSIGNAL */
    literals = word_out_meta.literal;
    for (int slot = 0; slot < PAIR; slot++) begin
      item = literals[slot];
      shift_bytes = 7'({item.offset, 3'b000}) + 7'(item.lit_len);
      extended = {word_out_data[slot*WORDS+2], word_out_data[slot*WORDS+1],
                  word_out_data[slot*WORDS], {(TAIL_BYTES * 8) {1'b0}}};
      aligned[slot] = (TAIL_BYTES * 8)'(extended >> {shift_bytes, 3'b000});
    end
  end

  assign compare_load   = !compare_valid_q || compare_done;
  assign word_out_ready = compare_load;

  // Look up the key and rule region of each literal's slot
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot is read here
    hit_t [PAIR-1:0] literals;
    hit_t            item;
    /* verilator lint_on UNUSEDSIGNAL */
    literals = word_out_meta.literal;
    for (int slot = 0; slot < PAIR; slot++) begin
      item = literals[slot];
      layout_key[slot] = rsm_verify_layout[item.slot].key;
      layout_rule_blocks[slot] = rsm_verify_layout[item.slot].rule_blocks;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else if (compare_load) begin
      compare_valid_q <= word_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_load && word_out_valid) begin
      compare_pair_q <= word_out_meta;
      compare_bytes_q <= aligned;
      compare_key_q <= layout_key;
      compare_rule_blocks_q <= layout_rule_blocks;
    end
  end

  // Compare each literal against raw or folded history
  // A literal that reaches back past the flow's restart point, whose bytes read as zero,
  // is refused.
  always_comb begin
    logic [TAIL_BYTES*8-1:0] history;
    logic [  TAIL_BYTES-1:0] byte_match;
    logic                    within_history;
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot and granule offset were used before the compare
    hit_t                    item;
    hit_t [PAIR-1:0]         literals;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [TAIL_BYTES*8-1:0] bytes;
    logic [PAIR-1:0]         presents;
    literals = compare_pair_q.literal;
    presents = compare_pair_q.present;
    for (int slot = 0; slot < PAIR; slot++) begin
      item = literals[slot];
      bytes = compare_bytes_q[slot];
      history = item.nocase ? window_fold_q[item.window] : window_raw_q[item.window];
      for (int index = 0; index < TAIL_BYTES; index++) begin
        byte_match[index] = (bytes[index*8+:8] == history[index*8+:8]) ||
                            (7'(index) < 7'(TAIL_BYTES) - 7'(item.lit_len));
      end
      within_history = (item.lit_len <= window_len_q[item.window]);
      confirmed[slot] = presents[slot] && item.lookup && within_history &&
                        (!item.long_literal || (&byte_match));
      has_records[slot] = item.direct || confirmed[slot];
      forward[slot] = presents[slot] && (has_records[slot] || item.last);
      release_window[slot] = presents[slot] && item.last && item.window_free;
      fanout_tag[slot] = item.tag;
      fanout_pos[slot] = item.pos;
      fanout_rule_base[slot] = item.rule_base;
      fanout_rec[slot] = item.rec;
      fanout_cnt[slot] = item.cnt;
      fanout_lit_len[slot] = item.lit_len;
      fanout_len_mask[slot] = item.len_mask;
      fanout_last[slot] = item.last;
    end
  end

  assign compare_done = compare_valid_q && ((forward == '0) || fanout_in_ready);
  assign window_release = compare_done ?
      WIN_W'(release_window[0]) + WIN_W'(release_window[1]) : '0;

  ppk_fanout #(
      .FANOUT_PORTS(FANOUT_PORTS),
      .PAIR        (PAIR)
  ) u_fanout (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .in_valid                (compare_valid_q && (forward != '0)),
      .in_ready                (fanout_in_ready),
      .in_present              (forward),
      .in_tag                  (fanout_tag),
      .in_pos                  (fanout_pos),
      .in_rule_base            (fanout_rule_base),
      .in_rule_blocks          (compare_rule_blocks_q),
      .in_key                  (compare_key_q),
      .in_rec                  (fanout_rec),
      .in_cnt                  (fanout_cnt),
      .in_lit_len              (fanout_lit_len),
      .in_len_mask             (fanout_len_mask),
      .in_has_records          (has_records),
      .in_last                 (fanout_last),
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

  // Keep the position of every item in flight, retired up to six a cycle
  assign flight_ready  = (flight_count_q != FLIGHT_COUNT_W'(FLIGHT));
  assign flight_valid  = (flight_count_q != '0);
  assign flight_oldest = flight_q[flight_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_head_q  <= '0;
      flight_tail_q  <= '0;
      flight_count_q <= '0;
    end else begin
      if (accept) begin
        flight_tail_q <= flight_tail_q + 1'b1;
      end
      flight_head_q  <= flight_head_q + FLIGHT_W'(fanout_retire);
      flight_count_q <= flight_count_q + FLIGHT_COUNT_W'(accept) - FLIGHT_COUNT_W'(fanout_retire);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      flight_q[flight_tail_q] <= {lane_verify_cand.tag, lane_verify_cand.pos};
    end
  end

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

  // Register the pair's confirmations, so that the compare ends at a flop and not at the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_new_q <= '0;
    end else begin
      confirm_new_q <= compare_done ? confirmed : '0;
    end
  end

  // Pulse one confirmation a cycle, since the status port is one bit wide
  // The count gains one when both literals of a pair confirm and loses one in a cycle that
  // brings none, so it steps by one and needs no adder from the compare.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_pending_q <= '0;
    end else if (&confirm_new_q) begin
      confirm_pending_q <= confirm_pending_q + 1'b1;
    end else if ((confirm_new_q == '0) && (confirm_pending_q != '0)) begin
      confirm_pending_q <= confirm_pending_q - 1'b1;
    end
  end

  // Status
  assign verify_csr_candidate = accept;
  assign verify_csr_confirm = (confirm_new_q != '0) || (confirm_pending_q != '0);
  assign verify_lane_idle = !flight_valid && index_idle && word_idle && fanout_idle;

endmodule
