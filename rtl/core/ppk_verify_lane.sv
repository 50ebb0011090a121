// Verifier pipeline of one lane

module ppk_verify_lane
  import ppk_pkg::*;
#(
    parameter int unsigned INDEX_PORTS = INDEX_REQS,
    parameter int unsigned WORD_PORTS = ITEM_WORDS,
    parameter int unsigned FANOUT_PORTS = FANOUT_WORDS,
    localparam int unsigned LIT_PORTS = WORD_PORTS + INDEX_PORTS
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

    // Literal store ports, word reads first
    output logic [LIT_PORTS-1:0]                  lit_req_valid,
    output logic [LIT_PORTS-1:0][ LIT_ADDR_W-1:0] lit_req_addr,
    output logic [LIT_PORTS-1:0][STORE_BANKS-1:0] lit_req_bank,
    input  logic [LIT_PORTS-1:0]                  lit_req_grant,
    input  logic [LIT_PORTS-1:0][     WORD_W-1:0] lit_resp_data,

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

  localparam int unsigned WINDOWS = VERIFY_WINDOWS;
  localparam int unsigned WIN_W = VERIFY_WINDOW_W;
  localparam int unsigned PAIR = 2;
  localparam int unsigned FLIGHT = 32;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT);
  localparam int unsigned FLIGHT_COUNT_W = $clog2(FLIGHT + 1);
  localparam int unsigned RETIRE_W = $clog2(3 * PAIR + 1);
  localparam int unsigned ROW_W = INDEX_ROWS_LOG2_MAX;

  typedef struct packed {
    logic [31:0]                        key;
    logic [LIT_ADDR_W-1:0]              lit_base;
    logic [RULE_ADDR_W-1:0]             rule_base;
    ppk_index_class_t [LEN_CLASSES-1:0] index_class;
  } layout_t;

  typedef struct packed {
    logic [31:0]                         key;
    logic [LIT_ADDR_W-1:0]               lit_base;
    logic [RULE_ADDR_W-1:0]              rule_base;
    ppk_verify_class_t [LEN_CLASSES-1:0] index_class;
  } hash_layout_t;

  // Intake stages
  logic                                                      accept;
  logic                                                      s1_valid_q;
  ppk_cand_t                                                 s1_cand_q;
  layout_t                                                   s1_layout_q;
  logic               [         WIN_W-1:0]                   s1_window_q;
  logic                                                      s1_move;
  logic                                                      s1_free;
  hash_layout_t                                              s1_hash_layout;
  ppk_index_class_t   [   LEN_CLASSES-1:0]                   s1_classes;
  logic                                                      s2_valid_q;
  ppk_cand_t                                                 s2_cand_q;
  hash_layout_t                                              s2_layout_q;
  logic               [         WIN_W-1:0]                   s2_window_q;
  logic                                                      s2_arrive_q;
  logic               [               2:0][             7:0] s2_raw_q;
  logic               [      FP_BYTES-1:0][             7:0] s2_fold_q;
  logic               [               2:0][             7:0] s2_raw;
  logic               [      FP_BYTES-1:0][             7:0] s2_fold;
  logic                                                      s2_move;
  logic                                                      s2_free;
  logic                                                      s3_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The slot was spent on the layout at intake
  ppk_cand_t                                                 s3_cand_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hash_layout_t                                              s3_layout_q;
  logic               [         WIN_W-1:0]                   s3_window_q;
  logic               [               2:0][             7:0] s3_raw_q;
  logic               [      FP_BYTES-1:0][             7:0] s3_fold_q;
  logic                                                      s3_move;
  logic                                                      s3_free;
  logic                                                      s3_prefilter;

  // History windows of candidates in flight
  logic               [  TAIL_BYTES*8-1:0]                   window_raw_q       [WINDOWS];
  logic               [  TAIL_BYTES*8-1:0]                   window_fold_q      [WINDOWS];
  logic               [     LIT_LEN_W-1:0]                   window_len_q       [WINDOWS];
  logic               [       WINDOWS-1:0]                   window_free_q;
  logic               [         WIN_W-1:0]                   window_next;
  logic               [       WINDOWS-1:0]                   window_next_onehot;
  logic                                                      window_alloc;
  logic               [       WINDOWS-1:0]                   window_release;
  logic                                                      walk_release;

  // Index row requests, hashed and placed
  logic               [   LEN_CLASSES-1:0]                   hash_fired;
  logic               [    INDEX_REQS-1:0]                   hash_req_valid;
  logic               [    INDEX_REQS-1:0][  LIT_ADDR_W-1:0] hash_req_addr;
  logic               [    INDEX_REQS-1:0][ STORE_BANKS-1:0] hash_req_bank;
  logic               [      FP_COUNT-1:0][        FP_W-1:0] hash_fp;
  ppk_verify_lookup_t                                        hash_meta;
  logic                                                      s4_valid_q;
  logic                                                      s4_free;
  ppk_verify_lookup_t                                        s4_meta_q;
  logic               [    INDEX_REQS-1:0]                   s4_req_valid_q;
  logic               [    INDEX_REQS-1:0][  LIT_ADDR_W-1:0] s4_req_addr_q;
  logic               [    INDEX_REQS-1:0][ STORE_BANKS-1:0] s4_req_bank_q;

  // Index read step
  logic                                                      index_in_ready;
  logic                                                      index_out_valid;
  logic                                                      index_out_ready;
  ppk_verify_lookup_t                                        index_out_meta;
  logic               [    INDEX_REQS-1:0][      WORD_W-1:0] index_out_data;
  logic                                                      index_idle;

  // Walk and word gather
  logic                                                      walk_valid;
  logic                                                      walk_ready;
  ppk_verify_hits_t                                          walk_item;
  logic                                                      walk_empty;
  logic                                                      walk_drop;
  logic                                                      walk_last;
  logic                                                      walk_left;
  logic               [FLIGHT_COUNT_W-1:0]                   beyond_count_q;
  logic                                                      gather_valid;
  logic                                                      gather_ready;
  logic                                                      fetch_valid;
  logic                                                      fetch_ready;
  ppk_verify_item_t                                          fetch_item;
  logic               [    ITEM_WORDS-1:0]                   fetch_req_valid;
  logic               [    ITEM_WORDS-1:0][  LIT_ADDR_W-1:0] fetch_req_addr;
  logic               [    ITEM_WORDS-1:0][ STORE_BANKS-1:0] fetch_req_bank;

  // Literal word read step
  logic                                                      word_out_valid;
  logic                                                      word_out_ready;
  ppk_verify_item_t                                          word_out_item;
  logic               [    ITEM_WORDS-1:0][      WORD_W-1:0] word_out_data;
  logic                                                      word_idle;

  // Literal pairs and compare
  logic                                                      pair_valid;
  logic               [          PAIR-1:0]                   pair_present;
  ppk_verify_pick_t   [          PAIR-1:0]                   pair_pick;
  logic                                                      compare_valid_q;
  logic               [          PAIR-1:0]                   compare_present_q;
  ppk_verify_pick_t   [          PAIR-1:0]                   compare_pick_q;
  logic               [          PAIR-1:0]                   confirmed;
  logic               [          PAIR-1:0]                   has_records;
  logic               [          PAIR-1:0]                   forward;
  logic               [          PAIR-1:0]                   release_window;
  logic                                                      compare_done;
  logic                                                      compare_load;

  // Fanout
  logic                                                      fanout_in_ready;
  logic               [      RETIRE_W-1:0]                   fanout_retire;
  logic                                                      fanout_idle;
  logic               [          PAIR-1:0][       TAG_W-1:0] fanout_tag;
  logic               [          PAIR-1:0][       POS_W-1:0] fanout_pos;
  logic               [          PAIR-1:0][ RULE_ADDR_W-1:0] fanout_rule_base;
  logic               [          PAIR-1:0][       REC_W-1:0] fanout_rec;
  logic               [          PAIR-1:0][FANOUT_CNT_W-1:0] fanout_cnt;
  logic               [          PAIR-1:0][   LIT_LEN_W-1:0] fanout_lit_len;
  logic               [          PAIR-1:0][             2:0] fanout_len_mask;
  logic               [          PAIR-1:0]                   fanout_last;

  // Progress
  ppk_watermark_t                                            flight_q           [ FLIGHT];
  logic               [      FLIGHT_W-1:0]                   flight_head_q;
  logic               [      FLIGHT_W-1:0]                   flight_tail_q;
  logic               [FLIGHT_COUNT_W-1:0]                   flight_count_q;
  logic                                                      flight_ready;
  logic                                                      flight_valid;
  ppk_watermark_t                                            flight_oldest;
  ppk_watermark_t                                            watermark_q;

  // Confirmations waiting for the one-bit status port
  logic               [          PAIR-1:0]                   confirm_new_q;
  logic               [              31:0]                   confirm_pending_q;

  // Lane state
  logic                                                      event_refused;
  logic                                                      event_taken;
  logic                                                      event_refused_q;

  // Take an item when intake and windows have room
  assign s3_move = s3_valid_q && s4_free;
  assign s3_free = !s3_valid_q || s3_move;
  assign s2_move = s2_valid_q && s3_free;
  assign s2_free = !s2_valid_q || s2_move;
  assign s1_move = s1_valid_q && s2_free;
  assign s1_free = !s1_valid_q || s1_move;
  assign verify_lane_cand_ready = s1_free && (window_free_q != '0) && flight_ready;
  assign accept = lane_verify_cand_valid && verify_lane_cand_ready;
  assign window_alloc = accept && (lane_verify_cand.kind == CAND_PREFILTER);

  // Read history as the candidate enters the second stage
  assign verify_lane_hist_valid = s1_move && (s1_cand_q.kind == CAND_PREFILTER);
  assign verify_lane_hist_pos = s1_cand_q.pos;
  assign verify_lane_hold_valid = s1_valid_q || s2_valid_q;
  assign verify_lane_hold_pos = s2_valid_q ? s2_cand_q.pos : s1_cand_q.pos;

  // Take the last eight folded and three raw bytes, the byte at the position first
  always_comb begin
    for (int back = 0; back < FP_BYTES; back++) begin
      s2_fold[back] = s2_arrive_q ? lane_verify_hist_folded[8*(TAIL_BYTES-1-back)+:8] :
                                    s2_fold_q[back];
    end
    for (int back = 0; back < 3; back++) begin
      s2_raw[back] = s2_arrive_q ? lane_verify_hist_data[8*(TAIL_BYTES-1-back)+:8] : s2_raw_q[back];
    end
  end

  // Turn each class layout into masks, a one-hot line shift and the base of its first column
  assign s1_classes = s1_layout_q.index_class;

  always_comb begin
    ppk_index_class_t                    class_layout;
    ppk_verify_class_t                   hash_class;
    ppk_verify_class_t [LEN_CLASSES-1:0] hash_classes;
    for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
      class_layout = s1_classes[length_class];
      hash_class.present = class_layout.present;
      hash_class.buckets = class_layout.buckets;
      hash_class.row_mask = ~(ROW_W'({ROW_W{1'b1}}) << class_layout.rows_log2);
      hash_class.column_mask = ~(STORE_BANK_W'({STORE_BANK_W{1'b1}}) << class_layout.columns_log2);
      hash_class.line_shift = STORE_BANK_W'((7'(1) << class_layout.columns_log2) >> 1);
      hash_class.column_base = s1_layout_q.lit_base + LIT_ADDR_W'(class_layout.first_column);
      hash_classes[length_class] = hash_class;
    end
    s1_hash_layout.key = s1_layout_q.key;
    s1_hash_layout.lit_base = s1_layout_q.lit_base;
    s1_hash_layout.rule_base = s1_layout_q.rule_base;
    s1_hash_layout.index_class = hash_classes;
  end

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
      s1_window_q <= window_next;
      s1_layout_q.key <= rsm_verify_layout[lane_verify_cand.slot].key;
      s1_layout_q.lit_base <= rsm_verify_layout[lane_verify_cand.slot].lit_base;
      s1_layout_q.rule_base <= rsm_verify_layout[lane_verify_cand.slot].rule_base;
      s1_layout_q.index_class <= rsm_verify_layout[lane_verify_cand.slot].index_class;
    end
    if (s1_move) begin
      s2_cand_q   <= s1_cand_q;
      s2_window_q <= s1_window_q;
      s2_layout_q <= s1_hash_layout;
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

  // Keep the window until the walk finds no hit or the candidate's last literal leaves the
  // compare. Windows are freed out of order, because a candidate without hits frees its own at
  // the walk while older ones still compare.
  always_comb begin
    window_next_onehot = '0;
    window_next = '0;
    for (int window = WINDOWS - 1; window >= 0; window--) begin
      if (window_free_q[window]) begin
        window_next_onehot = WINDOWS'(1) << window;
        window_next = WIN_W'(window);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_free_q <= '1;
    end else begin
      window_free_q <= (window_free_q & ~(window_alloc ? window_next_onehot : '0)) | window_release;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_arrive_q) begin
      window_raw_q[s2_window_q]  <= lane_verify_hist_data;
      window_fold_q[s2_window_q] <= lane_verify_hist_folded;
      window_len_q[s2_window_q]  <= lane_verify_hist_len;
    end
  end

  // Hash the fired classes to their rows and fingerprint the tail
  // The kind is compared in a signal of its own, because Icarus drives a compare of a struct
  // member in a port connection as unknown.
  assign s3_prefilter = (s3_cand_q.kind == CAND_PREFILTER);

  ppk_verify_hash u_hash (
      .prefilter  (s3_prefilter),
      .buckets    (s3_cand_q.buckets),
      .key        (s3_layout_q.key),
      .index_class(s3_layout_q.index_class),
      .folded     (s3_fold_q),
      .fired      (hash_fired),
      .req_valid  (hash_req_valid),
      .req_addr   (hash_req_addr),
      .req_bank   (hash_req_bank),
      .fp         (hash_fp)
  );

  always_comb begin
    hash_meta.head.tag = s3_cand_q.tag;
    hash_meta.head.pos = s3_cand_q.pos;
    hash_meta.head.prefilter = s3_prefilter;
    hash_meta.head.window = s3_window_q;
    hash_meta.head.lit_base = s3_layout_q.lit_base;
    hash_meta.head.rule_base = s3_layout_q.rule_base;
    hash_meta.fanout_rec = s3_cand_q.fanout_rec;
    hash_meta.fanout_cnt = s3_cand_q.fanout_cnt;
    hash_meta.lit_len = s3_cand_q.lit_len;
    hash_meta.len_mask = s3_cand_q.len_mask;
    hash_meta.fired = hash_fired;
    hash_meta.raw = s3_raw_q;
    hash_meta.folded = {s3_fold_q[2], s3_fold_q[1], s3_fold_q[0]};
    hash_meta.fp = hash_fp;
  end

  // Register the placed rows, so that the read step only packs them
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
      s4_meta_q      <= hash_meta;
      s4_req_valid_q <= hash_req_valid;
      s4_req_addr_q  <= hash_req_addr;
      s4_req_bank_q  <= hash_req_bank;
    end
  end

  ppk_verify_read #(
      .PORTS  (INDEX_PORTS),
      .REQS   (INDEX_REQS),
      .META_W ($bits(ppk_verify_lookup_t)),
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
      .port_req_valid(lit_req_valid[LIT_PORTS-1:WORD_PORTS]),
      .port_req_addr (lit_req_addr[LIT_PORTS-1:WORD_PORTS]),
      .port_req_bank (lit_req_bank[LIT_PORTS-1:WORD_PORTS]),
      .port_req_grant(lit_req_grant[LIT_PORTS-1:WORD_PORTS]),
      .port_resp_data(lit_resp_data[LIT_PORTS-1:WORD_PORTS]),
      .out_valid     (index_out_valid),
      .out_ready     (index_out_ready),
      .out_meta      (index_out_meta),
      .out_data      (index_out_data),
      .idle          (index_idle)
  );

  // Walk the rows, one candidate a cycle
  ppk_verify_walk u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (index_out_valid),
      .in_ready (index_out_ready),
      .in_meta  (index_out_meta),
      .in_data  (index_out_data),
      .out_valid(walk_valid),
      .out_ready(walk_ready),
      .out_item (walk_item)
  );

  // Free the window of a prefilter candidate without hits as it leaves the walk
  // Such a candidate leaves as one item whose only literal has neither lookup nor direct set.
  assign walk_empty = walk_item.head.prefilter && !walk_item.hit[0].lookup;
  assign walk_release = walk_valid && walk_ready && walk_empty;

  // Drop it instead when no older candidate is past the walk
  // It is then the oldest in flight, so it retires at once and the watermark passes it about
  // ten cycles sooner than through the compare and fanout.
  assign walk_drop = walk_valid && walk_empty && (beyond_count_q == '0);
  assign gather_valid = walk_valid && !walk_drop;
  assign walk_ready = walk_drop || gather_ready;

  // Count the candidates past the walk until the fanout retires them
  always_comb begin
    ppk_verify_hit_t [ITEM_LITERALS-1:0] hits;
    // Whole-record copy, so only the last flag is read
    /* verilator lint_off UNUSEDSIGNAL */
    ppk_verify_hit_t one;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ITEM_LITERALS-1:0] present;
    hits = walk_item.hit;
    present = walk_item.present;
    walk_last = 1'b0;
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      one = hits[literal];
      walk_last = walk_last || (present[literal] && one.last);
    end
  end

  assign walk_left = gather_valid && gather_ready && walk_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beyond_count_q <= '0;
    end else begin
      beyond_count_q <= beyond_count_q + FLIGHT_COUNT_W'(walk_left) - FLIGHT_COUNT_W'(fanout_retire);
    end
  end

  // Gather the distinct literal words of each item
  ppk_verify_gather u_gather (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (gather_valid),
      .in_ready     (gather_ready),
      .in_item      (walk_item),
      .out_valid    (fetch_valid),
      .out_ready    (fetch_ready),
      .out_item     (fetch_item),
      .out_req_valid(fetch_req_valid),
      .out_req_addr (fetch_req_addr),
      .out_req_bank (fetch_req_bank)
  );

  ppk_verify_read #(
      .PORTS  (WORD_PORTS),
      .REQS   (ITEM_WORDS),
      .META_W ($bits(ppk_verify_item_t)),
      .ADDR_W (LIT_ADDR_W),
      .ENTRIES(8)
  ) u_word (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (fetch_valid),
      .in_ready      (fetch_ready),
      .in_meta       (fetch_item),
      .in_req_valid  (fetch_req_valid),
      .in_req_addr   (fetch_req_addr),
      .in_req_bank   (fetch_req_bank),
      .port_req_valid(lit_req_valid[WORD_PORTS-1:0]),
      .port_req_addr (lit_req_addr[WORD_PORTS-1:0]),
      .port_req_bank (lit_req_bank[WORD_PORTS-1:0]),
      .port_req_grant(lit_req_grant[WORD_PORTS-1:0]),
      .port_resp_data(lit_resp_data[WORD_PORTS-1:0]),
      .out_valid     (word_out_valid),
      .out_ready     (word_out_ready),
      .out_meta      (word_out_item),
      .out_data      (word_out_data),
      .idle          (word_idle)
  );

  // Pair the literals across items and line their bytes up
  ppk_verify_pair u_pair (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (word_out_valid),
      .in_ready   (word_out_ready),
      .in_item    (word_out_item),
      .in_data    (word_out_data),
      .out_valid  (pair_valid),
      .out_ready  (compare_load),
      .out_present(pair_present),
      .out_pick   (pair_pick)
  );

  assign compare_load = !compare_valid_q || compare_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else if (compare_load) begin
      compare_valid_q <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_load && pair_valid) begin
      compare_present_q <= pair_present;
      compare_pick_q    <= pair_pick;
    end
  end

  // Compare each literal against raw or folded history
  // A literal that reaches back past the flow's restart point, whose bytes read as zero,
  // is refused. The window reads are guarded because 12 windows leave index values unused.
  always_comb begin
    logic                                window_used;
    logic             [TAIL_BYTES*8-1:0] history;
    logic             [TAIL_BYTES*8-1:0] bytes;
    logic             [  TAIL_BYTES-1:0] byte_match;
    logic                                within_history;
    ppk_verify_pick_t                    pick;
    /* verilator lint_off UNUSEDSIGNAL */
    // The word places and granule offset were spent on the alignment
    ppk_verify_lit_t                     literal;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int slot = 0; slot < PAIR; slot++) begin
      pick = compare_pick_q[slot];
      literal = pick.literal;
      window_used = ({1'b0, pick.head.window} < (WIN_W + 1)'(WINDOWS));
      history = !window_used ? '0 :
                literal.nocase ? window_fold_q[pick.head.window] : window_raw_q[pick.head.window];
      bytes = pick.bytes;
      for (int index = 0; index < TAIL_BYTES; index++) begin
        byte_match[index] = (bytes[index*8+:8] == history[index*8+:8]) ||
                            (7'(index) < 7'(TAIL_BYTES) - 7'(literal.lit_len));
      end
      within_history = window_used && (literal.lit_len <= window_len_q[pick.head.window]);
      confirmed[slot] = compare_present_q[slot] && literal.lookup && within_history &&
                        (!literal.long_literal || (&byte_match));
      has_records[slot] = literal.direct || confirmed[slot];
      forward[slot] = compare_present_q[slot] && (has_records[slot] || literal.last);
      release_window[slot] = compare_present_q[slot] && literal.last && literal.lookup;
      fanout_tag[slot] = pick.head.tag;
      fanout_pos[slot] = pick.head.pos;
      fanout_rule_base[slot] = pick.head.rule_base;
      fanout_rec[slot] = literal.rec;
      fanout_cnt[slot] = literal.cnt;
      fanout_lit_len[slot] = literal.lit_len;
      fanout_len_mask[slot] = literal.len_mask;
      fanout_last[slot] = literal.last;
    end
  end

  assign compare_done = compare_valid_q && ((forward == '0) || fanout_in_ready);

  always_comb begin
    window_release = '0;
    for (int slot = 0; slot < PAIR; slot++) begin
      if (compare_done && release_window[slot]) begin
        window_release[compare_pick_q[slot].head.window] = 1'b1;
      end
    end
    if (walk_release) begin
      window_release[walk_item.head.window] = 1'b1;
    end
  end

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

  // Keep the position of every item in flight, retired up to six a cycle by the fanout and one
  // by the walk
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
      flight_head_q <= flight_head_q + FLIGHT_W'(fanout_retire) + FLIGHT_W'(walk_drop);
      flight_count_q <= flight_count_q + FLIGHT_COUNT_W'(accept) - FLIGHT_COUNT_W'(fanout_retire) -
                        FLIGHT_COUNT_W'(walk_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      flight_q[flight_tail_q] <= {lane_verify_cand.tag, 1'b0, lane_verify_cand.pos};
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
