// Verifier unit testbench

module tb_verify;
  import ppk_pkg::*;

  localparam int unsigned BASE = 1000;
  localparam int unsigned PAYLOAD = 400;
  localparam int unsigned MAX_LITS = 96;
  localparam int unsigned MAX_ROWS_LOG2 = 6;
  localparam int unsigned LIT_LINES = 8;
  localparam int unsigned RULE_LINES = 8;
  localparam int unsigned LIT_BASE = 300;
  localparam int unsigned RULE_BASE = 1000;
  localparam int unsigned MAX_ITEMS = 4096;
  localparam int unsigned MAX_EVENTS = 8192;

  logic                                               clk;
  logic                                               rst_n;

  logic                                               store_wr_valid;
  logic                                               store_wr_ready;
  ppk_store_wr_t                                      store_wr;
  ppk_slot_layout_t [SLOTS-1:0]                       layout;
  logic             [LANES-1:0]                       cand_valid;
  logic             [LANES-1:0]                       cand_ready;
  ppk_cand_t        [LANES-1:0]                       cand;
  ppk_watermark_t   [LANES-1:0]                       lane_watermark;
  logic             [LANES-1:0]                       hist_valid;
  logic             [LANES-1:0][           POS_W-1:0] hist_pos;
  logic             [LANES-1:0][    TAIL_BYTES*8-1:0] hist_data;
  logic             [LANES-1:0][    TAIL_BYTES*8-1:0] hist_folded;
  logic             [LANES-1:0][       LIT_LEN_W-1:0] hist_len;
  logic             [LANES-1:0]                       hold_valid;
  logic             [LANES-1:0][           POS_W-1:0] hold_pos;
  logic             [LANES-1:0][EVENTS_PER_CYCLE-1:0] event_valid;
  logic             [LANES-1:0]                       event_ready;
  ppk_event_t       [LANES-1:0][EVENTS_PER_CYCLE-1:0] events;
  ppk_watermark_t   [LANES-1:0]                       track_watermark;
  logic             [LANES-1:0]                       perf_candidate;
  logic             [LANES-1:0]                       perf_confirm;
  logic             [LANES-1:0][                 2:0] perf_events;
  logic                                               idle;

  ppk_verify u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rsm_verify_store_wr_valid(store_wr_valid),
      .verify_rsm_store_wr_ready(store_wr_ready),
      .rsm_verify_store_wr      (store_wr),
      .rsm_verify_layout        (layout),
      .lane_verify_cand_valid   (cand_valid),
      .verify_lane_cand_ready   (cand_ready),
      .lane_verify_cand         (cand),
      .lane_verify_watermark    (lane_watermark),
      .verify_lane_hist_valid   (hist_valid),
      .verify_lane_hist_pos     (hist_pos),
      .lane_verify_hist_data    (hist_data),
      .lane_verify_hist_folded  (hist_folded),
      .lane_verify_hist_len     (hist_len),
      .verify_lane_hold_valid   (hold_valid),
      .verify_lane_hold_pos     (hold_pos),
      .verify_track_event_valid (event_valid),
      .track_verify_event_ready (event_ready),
      .verify_track_event       (events),
      .verify_track_watermark   (track_watermark),
      .verify_csr_candidate     (perf_candidate),
      .verify_csr_confirm       (perf_confirm),
      .verify_csr_events        (perf_events),
      .verify_csr_idle          (idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Ruleset under test
  int unsigned             lit_count;
  int unsigned             lit_len       [    MAX_LITS];
  logic                    lit_nocase    [    MAX_LITS];
  logic                    lit_suffix    [    MAX_LITS];
  logic        [      7:0] lit_bytes     [    MAX_LITS] [        64];
  int unsigned             lit_rec       [    MAX_LITS];
  int unsigned             lit_cnt       [    MAX_LITS];
  logic                    lit_placed    [    MAX_LITS];
  int                      lit_class     [    MAX_LITS];
  int                      lit_row       [    MAX_LITS];
  int                      lit_word      [    MAX_LITS];
  int                      lit_words     [    MAX_LITS];
  logic        [     31:0] key;
  int unsigned             rows_log2     [ LEN_CLASSES];
  int unsigned             columns_log2  [ LEN_CLASSES];
  int unsigned             first_column  [ LEN_CLASSES];
  logic        [     63:0] index_rows    [ LEN_CLASSES] [1<<MAX_ROWS_LOG2] [4];
  int unsigned             index_used    [ LEN_CLASSES] [1<<MAX_ROWS_LOG2];
  logic        [      7:0] lit_region    [LIT_LINES*64*32];
  logic                    lit_taken     [ LIT_LINES*64];
  logic        [      3:0] granule_used  [ LIT_LINES*64];
  logic                    outside_limits;
  int unsigned             shared_words;
  logic                    rule_taken    [RULE_LINES*64];
  logic        [    127:0] records       [RULE_LINES*128];
  int unsigned             overflow_rows;
  int unsigned             unplaced;

  // Bucket split of the ruleset
  int unsigned               first_bucket [LEN_CLASSES+1];
  logic        [BUCKETS-1:0] class_buckets[  LEN_CLASSES];

  // Payload and items per lane
  logic        [      7:0] payload       [       LANES] [   PAYLOAD];
  ppk_cand_t               items         [       LANES] [ MAX_ITEMS];
  int unsigned             item_count    [       LANES];
  int unsigned             item_next     [       LANES];
  ppk_event_t              expected      [       LANES] [MAX_EVENTS];
  logic                    matched       [       LANES] [MAX_EVENTS];
  int unsigned             expected_count[       LANES];
  int unsigned             received_count[       LANES];
  int unsigned             bad_events    [       LANES];
  int unsigned             order_errors  [       LANES];
  logic        [POS_W-1:0] last_pos      [       LANES];
  logic        [TAG_W-1:0] last_tag      [       LANES];
  int                      backpressure;
  int                      lane_gap;
  int                      event_hold;
  logic                    restart;
  logic                    plant_shared;
  int                      plant_stride;
  int                      shared_list   [    MAX_LITS];
  int unsigned             shared_count;
  int unsigned             flight_max    [       LANES];
  int unsigned             flight_full   [       LANES];
  int unsigned             mark_errors   [       LANES];
  int unsigned             bank_clashes  [       LANES];
  int unsigned             pairs_across  [       LANES];
  int unsigned             pairs_within  [       LANES];
  int unsigned             pairs_straddle[       LANES];
  int unsigned             passed;
  int unsigned             failed;
  int unsigned             seed;

  // Draw from a small alphabet so literals recur
  function automatic logic [7:0] letter(input int count);
    logic [7:0] alphabet[8];
    alphabet = '{8'h61, 8'h62, 8'h63, 8'h64, 8'h41, 8'h42, 8'h78, 8'h79};
    return alphabet[$urandom%count];
  endfunction

  function automatic logic [7:0] fold(input logic [7:0] value);
    return ((value >= 8'h41) && (value <= 8'h5A)) ? value + 8'h20 : value;
  endfunction

  function automatic logic [7:0] byte_at(input int lane, input longint pos);
    if ((pos < BASE) || (pos >= BASE + PAYLOAD)) begin
      return 8'h00;
    end
    return payload[lane][pos-BASE];
  endfunction

  // Index functions written again from the specification, apart from the design's package
  function automatic logic [3:0] substitute(input logic [3:0] value);
    logic [3:0] table_value[16];
    table_value = '{4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD, 4'h3, 4'hE, 4'hF, 4'h8, 4'h4,
                    4'h7, 4'h1, 4'h2};
    return table_value[value];
  endfunction

  function automatic logic [7:0] mix_byte(input logic [7:0] value, input int back);
    logic [7:0] keyed;
    keyed = value ^ key[8*(back%4)+:8] ^ ((back >= 4) ? 8'h9E : 8'h00);
    return {substitute(keyed[7:4]), substitute(keyed[3:0])};
  endfunction

  function automatic logic [7:0] times_two(input logic [7:0] value, input int count);
    logic [7:0] result;
    result = value;
    for (int step = 0; step < count; step++) begin
      result = {result[6:0], 1'b0} ^ (result[7] ? 8'h1D : 8'h00);
    end
    return result;
  endfunction

  function automatic logic [23:0] rotate24(input logic [23:0] value, input int count);
    return 24'((value << count) | (value >> (24 - count)));
  endfunction

  // Folded byte back places before the end of a literal
  function automatic logic [7:0] lit_back(input int lit, input int back);
    return fold(lit_bytes[lit][lit_len[lit]-1-back]);
  endfunction

  function automatic logic [23:0] lit_fingerprint(input int lit);
    int          count;
    logic [23:0] sum;
    logic [ 7:0] mixed;
    logic [23:0] value;
    count = (lit_len[lit] < 8) ? lit_len[lit] : 8;
    sum = 24'd0;
    for (int back = 0; back < count; back++) begin
      mixed = mix_byte(lit_back(lit, back), back);
      sum = sum ^ {mixed, times_two(mixed, back), times_two(mixed, 2 * back)};
    end
    value = sum ^ rotate24(key[23:0], count);
    for (int nibble = 0; nibble < 6; nibble++) begin
      value[4*nibble+:4] = substitute(value[4*nibble+:4]);
    end
    return value ^ rotate24(value, 7) ^ rotate24(value, 13);
  endfunction

  function automatic int lit_home(input int lit);
    logic [31:0] value;
    logic [31:0] mixed;
    logic [11:0] hash;
    int          length_class;
    length_class = lit_class[lit];
    value = '0;
    for (int back = 0; back < 4 && back < lit_len[lit]; back++) begin
      value[8*back+:8] = lit_back(lit, back);
    end
    if (length_class == LEN_CLASS_LONG) begin
      for (int back = 4; back < 8; back++) begin
        value[8*(back-4)+:8] = value[8*(back-4)+:8] ^ mix_byte(lit_back(lit, back), back);
      end
    end
    mixed = value ^ key ^ (32'(length_class) << 30);
    hash = mixed[11:0] ^ mixed[23:12] ^ {4'd0, mixed[31:24]} ^ {mixed[7:0], 4'd0};
    return int'(hash) % (1 << rows_log2[length_class]);
  endfunction

  // Region word of an index row
  function automatic int row_word(input int length_class, input int row);
    return ((row >> columns_log2[length_class]) * 64) + int'(first_column[length_class]) +
        (row % (1 << columns_log2[length_class]));
  endfunction

  // Literals that can end at one position: one is a suffix of the other, folded
  function automatic logic co_match(input int first, input int second);
    int shorter;
    int longer;
    shorter = (lit_len[first] <= lit_len[second]) ? first : second;
    longer  = (shorter == first) ? second : first;
    for (int back = 0; back < lit_len[shorter]; back++) begin
      if (lit_back(shorter, back) != lit_back(longer, back)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Rows of one class that a lookup can read together, home and next
  function automatic logic rows_near(input int length_class, input int first, input int second);
    int rows;
    rows = 1 << rows_log2[length_class];
    return (first == second) || (((first + 1) % rows) == second) ||
        (((second + 1) % rows) == first);
  endfunction

  // Place a literal's words on one line of its class's word columns, apart in column from
  // every literal of a nearby row of its class
  task automatic place_words(input int lit, input int low_column, input int high_column,
                             input int count, output int word);
    logic [63:0] forbidden;
    logic        clash;
    int          start;
    forbidden = '0;
    for (int other = 0; other < lit; other++) begin
      if (lit_placed[other] && (lit_class[other] == lit_class[lit]) && (lit_words[other] > 0) &&
          rows_near(lit_class[lit], lit_row[other], lit_row[lit])) begin
        for (int other_index = 0; other_index < lit_words[other]; other_index++) begin
          forbidden[(lit_word[other]+other_index)%64] = 1'b1;
        end
      end
    end
    word = -1;
    for (int attempt = 0; attempt < 200 && word < 0; attempt++) begin
      start = ($urandom % LIT_LINES) * 64 + low_column +
              ($urandom % (high_column - low_column + 2 - count));
      clash = 1'b0;
      for (int index = 0; index < count; index++) begin
        clash = clash || lit_taken[start+index] || forbidden[(start+index)%64];
      end
      if (!clash) begin
        word = start;
      end
    end
  endtask

  // Share a word with a nearby 4- to 7-byte literal when a granule is free, as packing does,
  // trying the preferred literal first
  task automatic share_word(input int lit, input int preferred, output int word,
                            output int offset);
    logic clash;
    int   candidate;
    int   other;
    word = -1;
    offset = 0;
    for (int step = -1; step < lit && word < 0; step++) begin
      other = (step < 0) ? preferred : step;
      if ((other >= 0) && lit_placed[other] && (lit_class[other] == LEN_CLASS_MID) &&
          rows_near(LEN_CLASS_MID, lit_row[other], lit_row[lit])) begin
        candidate = lit_word[other];
        clash = 1'b0;
        for (int near = 0; near < lit; near++) begin
          if (lit_placed[near] && (lit_class[near] == LEN_CLASS_MID) &&
              rows_near(LEN_CLASS_MID, lit_row[near], lit_row[lit]) &&
              ((lit_word[near] % 64) == (candidate % 64)) && (lit_word[near] != candidate)) begin
            clash = 1'b1;
          end
        end
        for (int granule = 0; granule < 4 && !clash && word < 0; granule++) begin
          if (!granule_used[candidate][granule] && (8 * granule + lit_len[lit] <= 32)) begin
            word = candidate;
            offset = granule;
          end
        end
      end
    end
  endtask

  // Place a literal's records on one line of rule columns 0 to 47, apart in column from every
  // literal that can end with it
  task automatic place_records(input int lit, input int count, output int word);
    logic [63:0] forbidden;
    logic        clash;
    int          start;
    int          other_words;
    forbidden = '0;
    for (int other = 0; other < lit; other++) begin
      if (lit_placed[other] && co_match(lit, other)) begin
        other_words = ((lit_rec[other] % 2) + lit_cnt[other] + 1) / 2;
        for (int other_index = 0; other_index < other_words; other_index++) begin
          forbidden[(lit_rec[other]/2+other_index)%64] = 1'b1;
        end
      end
    end
    word = -1;
    for (int attempt = 0; attempt < 400 && word < 0; attempt++) begin
      start = ($urandom % RULE_LINES) * 64 + ($urandom % (49 - count));
      clash = 1'b0;
      for (int index = 0; index < count; index++) begin
        clash = clash || rule_taken[start+index] || forbidden[(start+index)%64];
      end
      if (!clash) begin
        word = start;
      end
    end
    if (word >= 0) begin
      for (int index = 0; index < count; index++) begin
        rule_taken[word+index] = 1'b1;
      end
    end
  endtask

  // Build literals of every length 2 to 64 plus random ones, then the index and both regions
  task automatic build_ruleset(input int extra);
    int          length;
    int          row;
    int          target;
    int          offset;
    int          count;
    int          word;
    int          odd;
    logic [63:0] entry;
    logic [ 7:0] family_tail [8];
    logic        suffix;
    lit_count = 0;
    rows_log2 = '{1, 1, 3, 6};
    columns_log2 = '{1, 1, 1, 3 + ($urandom % 2)};
    first_column = '{20, 18, 16, 0};
    // Place first eight literals that end in the same eight bytes, so that they fill a row and
    // its next and hit together, past six hits and four words
    if (outside_limits) begin
      for (int position = 0; position < 8; position++) begin
        family_tail[position] = letter(6);
      end
      for (int member = 0; member < 8; member++) begin
        length = 9 + member;
        lit_len[lit_count] = length;
        lit_suffix[lit_count] = 1'b0;
        lit_class[lit_count] = LEN_CLASS_LONG;
        lit_nocase[lit_count] = 1'b0;
        for (int position = 0; position < 64; position++) begin
          lit_bytes[lit_count][position] = 8'h00;
        end
        for (int position = 0; position < length; position++) begin
          lit_bytes[lit_count][position] = (position >= length - 8) ?
              family_tail[position-length+8] : letter(6);
        end
        lit_cnt[lit_count] = 1 + ($urandom % 8);
        lit_count++;
      end
    end
    // Extras are 4 to 7 bytes, suffixes of the literal before, which share its index row and
    // can share its word, or of any length
    for (int index = 2; index <= 64 + extra; index++) begin
      suffix = (index > 64) && (index % 3 == 1) && (lit_class[lit_count-1] == LEN_CLASS_MID) &&
               (lit_len[lit_count-1] > 4);
      if (index <= 64) begin
        length = index;
      end else if (suffix) begin
        length = lit_len[lit_count-1] - 1;
      end else if (index % 3 != 2) begin
        length = 4 + ($urandom(seed) % 4);
      end else begin
        length = 2 + ($urandom(seed) % 63);
      end
      seed = seed + 1;
      lit_len[lit_count] = length;
      lit_suffix[lit_count] = suffix;
      lit_class[lit_count] = (length == 2) ? LEN_CLASS_2 : (length == 3) ? LEN_CLASS_3 :
                             (length < 8) ? LEN_CLASS_MID : LEN_CLASS_LONG;
      lit_nocase[lit_count] = suffix ? lit_nocase[lit_count-1] : (($urandom % 3) == 0);
      for (int position = 0; position < 64; position++) begin
        lit_bytes[lit_count][position] = 8'h00;
      end
      for (int position = 0; position < length; position++) begin
        lit_bytes[lit_count][position] = letter(6);
        if (suffix) begin
          lit_bytes[lit_count][position] = lit_bytes[lit_count-1][position+1];
        end else if (lit_nocase[lit_count]) begin
          lit_bytes[lit_count][position] = fold(lit_bytes[lit_count][position]);
        end
      end
      lit_cnt[lit_count] = (lit_count % 5 == 0) ? 8 : 1 + ($urandom % 8);
      lit_count++;
    end
    for (int index = 0; index < RULE_LINES * 128; index++) begin
      records[index] = {$urandom, $urandom, $urandom, $urandom};
    end
    key = $urandom;
    for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
      for (int row_index = 0; row_index < (1 << MAX_ROWS_LOG2); row_index++) begin
        index_used[length_class][row_index] = 0;
        for (int entry_index = 0; entry_index < 4; entry_index++) begin
          index_rows[length_class][row_index][entry_index] = '0;
        end
      end
    end
    for (int index = 0; index < LIT_LINES * 64 * 32; index++) begin
      lit_region[index] = 8'h00;
    end
    for (int index = 0; index < LIT_LINES * 64; index++) begin
      lit_taken[index] = 1'b0;
      granule_used[index] = '0;
    end
    shared_words = 0;
    for (int index = 0; index < RULE_LINES * 64; index++) begin
      rule_taken[index] = 1'b0;
    end
    overflow_rows = 0;
    unplaced = 0;
    for (int lit = 0; lit < lit_count; lit++) begin
      length = lit_len[lit];
      row = lit_home(lit);
      target = -1;
      if (index_used[lit_class[lit]][row] < 4) begin
        target = row;
      end else if (index_used[lit_class[lit]][(row+1)%(1<<rows_log2[lit_class[lit]])] < 4) begin
        target = (row + 1) % (1 << rows_log2[lit_class[lit]]);
        overflow_rows++;
        for (int entry_index = 0; entry_index < 4; entry_index++) begin
          index_rows[lit_class[lit]][row][entry_index][0] = 1'b1;
        end
      end
      lit_row[lit] = target;
      lit_words[lit] = 0;
      lit_word[lit] = 0;
      offset = 0;
      word = 0;
      if ((target >= 0) && (length >= 4)) begin
        offset = $urandom % (((96 - length) / 8 < 4) ? (96 - length) / 8 + 1 : 4);
        count = (8 * offset + length + 31) / 32;
        word = -1;
        if ((lit_class[lit] == LEN_CLASS_MID) && (lit_suffix[lit] || ($urandom % 4 != 0))) begin
          share_word(lit, lit_suffix[lit] ? lit - 1 : -1, word, offset);
          count = 1;
          if (word >= 0) begin
            shared_words++;
          end
        end
        if (word >= 0) begin
          // Shared with a nearby literal
        end else if (lit_class[lit] == LEN_CLASS_MID) begin
          count = (8 * offset + length + 31) / 32;
          place_words(lit, 22, 29, count, word);
        end else begin
          place_words(lit, 30, 63, count, word);
        end
        if (word < 0) begin
          target = -1;
        end else begin
          lit_word[lit] = word;
          lit_words[lit] = count;
        end
      end
      odd = $urandom % 2;
      if (target >= 0) begin
        place_records(lit, (odd + lit_cnt[lit] + 1) / 2, word);
        if (word < 0) begin
          target = -1;
        end else begin
          lit_rec[lit] = 2 * word + odd;
        end
      end
      lit_placed[lit] = (target >= 0);
      if (target < 0) begin
        unplaced++;
        lit_words[lit] = 0;
        continue;
      end
      for (int index = 0; index < lit_words[lit]; index++) begin
        lit_taken[lit_word[lit]+index] = 1'b1;
      end
      for (int granule = offset; granule < offset + (length + 7) / 8; granule++) begin
        if (length >= 4) begin
          granule_used[lit_word[lit]+granule/4][granule%4] = 1'b1;
        end
      end
      entry = '0;
      entry[6:1] = 6'(length - 1);
      entry[7] = lit_nocase[lit];
      if (length < 4) begin
        entry[15:8]  = lit_bytes[lit][length-1];
        entry[23:16] = lit_bytes[lit][length-2];
        entry[31:24] = (length >= 3) ? lit_bytes[lit][length-3] : 8'h00;
      end else begin
        entry[31:8] = lit_fingerprint(lit);
        entry[45:32] = 14'(4 * lit_word[lit] + offset);
        for (int position = 0; position < length; position++) begin
          lit_region[32*lit_word[lit]+8*offset+position] = lit_bytes[lit][position];
        end
      end
      entry[60:46] = 15'(lit_rec[lit]);
      entry[63:61] = 3'(lit_cnt[lit] - 1);
      if ((target == row) && (index_used[lit_class[lit]][row] > 0)) begin
        entry[0] = index_rows[lit_class[lit]][row][0][0];
      end
      index_rows[lit_class[lit]][target][index_used[lit_class[lit]][target]] = entry;
      index_used[lit_class[lit]][target]++;
    end
    for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
      for (int row_index = 0; row_index < (1 << rows_log2[length_class]); row_index++) begin
        for (int entry_index = 0; entry_index < 4; entry_index++) begin
          for (int position = 0; position < 8; position++) begin
            lit_region[row_word(length_class, row_index)*32+entry_index*8+position] =
                index_rows[length_class][row_index][entry_index][8*position+:8];
          end
        end
      end
    end
  endtask

  // List the longer literal of every pair that shares a literal word and can end at one position
  task automatic find_shared_pairs();
    int longer;
    shared_count = 0;
    for (int lit = 0; lit < lit_count; lit++) begin
      for (int other = 0; other < lit; other++) begin
        if (lit_placed[lit] && lit_placed[other] && (lit_words[lit] > 0) &&
            (lit_words[other] > 0) && (lit_word[lit] == lit_word[other]) && co_match(lit, other)) begin
          longer = (lit_len[lit] >= lit_len[other]) ? lit : other;
          shared_list[shared_count] = longer;
          shared_count++;
        end
      end
    end
  endtask

  // Split the buckets at random among the classes, at least one each
  // The split draws from a generator of its own, so the rest of the run sees the same random
  // sequence for a given seed.
  task automatic choose_split();
    logic        [BUCKETS-1:0] cuts;
    int unsigned               cut;
    int unsigned               cut_count;
    int unsigned               split_seed;
    int unsigned               cls;
    split_seed = seed;
    cuts = '0;
    cut_count = 0;
    while (cut_count < LEN_CLASSES - 1) begin
      cut = 1 + ($unsigned($random(split_seed)) % (BUCKETS - 1));
      if (!cuts[cut]) begin
        cuts[cut] = 1'b1;
        cut_count++;
      end
    end
    first_bucket[0] = 0;
    first_bucket[LEN_CLASSES] = BUCKETS;
    cls = 1;
    for (int bucket = 1; bucket < BUCKETS; bucket++) begin
      if (cuts[bucket]) begin
        first_bucket[cls] = bucket;
        cls++;
      end
    end
    for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        class_buckets[length_class][bucket] = (bucket >= first_bucket[length_class]) &&
                                              (bucket < first_bucket[length_class+1]);
      end
    end
    $display("  buckets from %0d, %0d, %0d and %0d for classes 0 to 3", first_bucket[0],
             first_bucket[1], first_bucket[2], first_bucket[3]);
  endtask

  // One bucket of a length class, picked by a number
  function automatic logic [BUCKETS-1:0] class_bucket(input int length_class,
                                                      input int unsigned pick);
    int unsigned width;
    width = first_bucket[length_class+1] - first_bucket[length_class];
    return BUCKETS'(1) << (first_bucket[length_class] + pick % width);
  endfunction

  // Slot layout of one length class
  function automatic ppk_index_class_t class_layout(input int length_class);
    ppk_index_class_t value;
    value.present = 1'b1;
    value.buckets = class_buckets[length_class];
    value.first_column = 6'(first_column[length_class]);
    value.columns_log2 = 3'(columns_log2[length_class]);
    value.rows_log2 = 4'(rows_log2[length_class]);
    return value;
  endfunction

  // Records of a one-byte or approximate item, in rule columns 48 to 63 that no literal uses
  function automatic int direct_rec(input int count);
    int odd;
    int words;
    odd = $urandom % 2;
    words = (odd + count + 1) / 2;
    return 2 * ((($urandom % RULE_LINES) * 64) + 48 + ($urandom % (17 - words))) + odd;
  endfunction

  // Write both store regions through the ruleset manager port, region word w at base + w
  task automatic load_stores();
    logic [WORD_W-1:0] word;
    for (int index = 0; index < LIT_LINES * 64; index++) begin
      for (int position = 0; position < 32; position++) begin
        word[8*position+:8] = lit_region[index*32+position];
      end
      store_wr_valid <= 1'b1;
      store_wr.store <= STORE_LIT;
      store_wr.addr  <= RULE_ADDR_W'(LIT_BASE + index);
      store_wr.data  <= word;
      do begin
        @(negedge clk);
      end while (!store_wr_ready);
      @(posedge clk);
    end
    for (int index = 0; index < RULE_LINES * 64; index++) begin
      store_wr_valid <= 1'b1;
      store_wr.store <= STORE_RULE;
      store_wr.addr  <= RULE_ADDR_W'(RULE_BASE + index);
      store_wr.data  <= {records[2*index+1], records[2*index]};
      do begin
        @(negedge clk);
      end while (!store_wr_ready);
      @(posedge clk);
    end
    store_wr_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Keep the byte outside the loop: Icarus crashes on a loop-body local with an early return
  function automatic logic lit_matches(input int lane, input int lit, input int pos);
    logic [7:0] value;
    for (int position = 0; position < lit_len[lit]; position++) begin
      if (pos - lit_len[lit] + 1 < BASE) begin
        return 1'b0;
      end
      value = byte_at(lane, pos - lit_len[lit] + 1 + position);
      if (lit_nocase[lit]) begin
        value = fold(value);
      end
      if (value != lit_bytes[lit][position]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic expect_records(input int lane, input logic [TAG_W-1:0] tag, input int pos,
                                input int rec, input int count, input int length,
                                input logic [2:0] mask);
    ppk_event_t track_event;
    for (int index = 0; index < count; index++) begin
      track_event.tag = tag;
      track_event.end_pos = POS_W'(pos);
      track_event.lit_len = LIT_LEN_W'(length);
      track_event.len_mask = mask;
      track_event.rec = records[rec+index];
      expected[lane][expected_count[lane]] = track_event;
      matched[lane][expected_count[lane]] = 1'b0;
      expected_count[lane]++;
    end
  endtask

  // Payload with planted literals, items at each position, and the brute-force answer
  task automatic build_lane(input int lane, input int copy_from, input int class_mode,
                            input int extras);
    int                    lit;
    int                    start;
    ppk_cand_t             item;
    logic      [TAG_W-1:0] tag;
    logic      [     31:0] pick;
    if (copy_from >= 0) begin
      for (int index = 0; index < PAYLOAD; index++) begin
        payload[lane][index] = payload[copy_from][index];
      end
    end else begin
      for (int index = 0; index < PAYLOAD; index++) begin
        payload[lane][index] = letter(8);
      end
      for (int plant = 0; plant < ((plant_stride > 0) ? 0 : 40); plant++) begin
        if (plant_shared && (shared_count > 0)) begin
          lit = shared_list[$urandom%shared_count];
        end else begin
          lit = (outside_limits && ($urandom % 2 == 0)) ? $urandom % 8 : $urandom % lit_count;
        end
        start = $urandom % (PAYLOAD - lit_len[lit]);
        for (int position = 0; position < lit_len[lit]; position++) begin
          payload[lane][start+position] = lit_bytes[lit][position];
          if (lit_nocase[lit] && ($urandom % 2 == 1)) begin
            payload[lane][start+position] = lit_bytes[lit][position] ^ 8'h20;
          end
        end
      end
    end
    // Plant literals of at most plant_stride bytes, one every plant_stride positions
    if ((copy_from < 0) && (plant_stride > 0)) begin
      for (start = 0; start + plant_stride <= PAYLOAD; start += plant_stride) begin
        do lit = $urandom % lit_count; while (lit_len[lit] > plant_stride);
        for (int position = 0; position < lit_len[lit]; position++) begin
          payload[lane][start+position] = lit_bytes[lit][position];
        end
      end
    end
    item_count[lane] = 0;
    expected_count[lane] = 0;
    for (int pos = BASE + 1; pos < BASE + PAYLOAD; pos++) begin
      tag = (pos < BASE + PAYLOAD / 2) ? TAG_W'(3 + lane) : TAG_W'(8 + lane);
      item = '0;
      item.tag = tag;
      item.slot = SLOT_W'(2);
      item.pos = POS_W'(pos);
      if ((extras == 2) || (extras && ($urandom % 7 == 0))) begin
        if ($urandom % 2) begin
          item.kind = CAND_ONE_BYTE;
        end else begin
          item.kind = CAND_APPROX;
        end
        item.fanout_cnt = FANOUT_CNT_W'(1 + ($urandom % 8));
        item.fanout_rec = REC_W'(direct_rec(int'(item.fanout_cnt)));
        item.lit_len = (item.kind == CAND_ONE_BYTE) ? LIT_LEN_W'(1) : LIT_LEN_W'(4 + $urandom % 29);
        item.len_mask = (item.kind == CAND_ONE_BYTE) ? 3'b010 : 3'(1 + $urandom % 7);
        // Count apart from the index, which Icarus crashes on
        items[lane][item_count[lane]] = item;
        item_count[lane]++;
        expect_records(lane, tag, pos, int'(item.fanout_rec), int'(item.fanout_cnt),
                       int'(item.lit_len), item.len_mask);
      end
      item = '0;
      item.tag = tag;
      item.slot = SLOT_W'(2);
      item.pos = POS_W'(pos);
      item.kind = CAND_PREFILTER;
      // Fire one bucket, one bucket in every class or one in each of a random set of classes
      if (class_mode == 0) begin
        item.buckets = BUCKETS'(1) << ($urandom % BUCKETS);
      end else if (class_mode == 2) begin
        for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
          item.buckets = item.buckets | class_bucket(length_class, pos);
        end
      end else if (class_mode == 3) begin
        item.buckets = '0;
      end else begin
        pick = $urandom;
        for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
          if (pick[length_class]) begin
            item.buckets = item.buckets |
                class_bucket(length_class, pick >> (8 * length_class + 4));
          end
        end
      end
      if (item.buckets != '0) begin
        // Count apart from the index, which Icarus crashes on
        items[lane][item_count[lane]] = item;
        item_count[lane]++;
        for (int index = 0; index < lit_count; index++) begin
          logic fired;
          fired = (item.buckets & class_buckets[lit_class[index]]) != '0;
          if (lit_placed[index] && fired && lit_matches(lane, index, pos)) begin
            expect_records(lane, tag, pos, lit_rec[index], lit_cnt[index], lit_len[index], 3'b010);
          end
        end
      end
    end
  endtask

  // Lane models: items, watermark and history reads
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      for (int index = 0; index < TAIL_BYTES; index++) begin
        hist_data[lane][8*index+:8] <= byte_at(lane, longint'(hist_pos[lane]) - 63 + index);
        hist_folded[lane][8*index+:8] <= fold(byte_at(lane, longint'(hist_pos[lane]) - 63 + index));
      end
      // Valid bytes end at the read position and start at the payload base
      if (longint'(hist_pos[lane]) < BASE) begin
        hist_len[lane] <= '0;
      end else if (longint'(hist_pos[lane]) - BASE + 1 > TAIL_BYTES) begin
        hist_len[lane] <= LIT_LEN_W'(TAIL_BYTES);
      end else begin
        hist_len[lane] <= LIT_LEN_W'(longint'(hist_pos[lane]) - BASE + 1);
      end
    end

    always_ff @(posedge clk) begin
      if (restart) begin
        item_next[lane] <= 0;
      end else if (cand_valid[lane] && cand_ready[lane]) begin
        item_next[lane] <= item_next[lane] + 1;
      end
    end

    always_comb begin
      ppk_cand_t next_item;
      next_item = items[lane][item_next[lane]];
      if (item_next[lane] < item_count[lane]) begin
        cand[lane] = next_item;
        lane_watermark[lane] = {next_item.tag, 1'b0, next_item.pos};
      end else begin
        cand[lane] = '0;
        lane_watermark[lane] = {TAG_W'(8 + lane), MARK_W'(BASE + PAYLOAD)};
      end
    end

    always_ff @(posedge clk) begin
      if (restart) begin
        cand_valid[lane] <= 1'b0;
      end else if (!cand_valid[lane] || cand_ready[lane]) begin
        cand_valid[lane] <= (item_next[lane] + ((cand_valid[lane] && cand_ready[lane]) ? 1 : 0) <
                             item_count[lane]) && (($urandom % 100) >= lane_gap);
      end
      event_ready[lane] <= (event_hold == 0) && (($urandom % 100) >= backpressure);
    end

    // Score events as they are taken
    always @(posedge clk) begin
      if (event_ready[lane]) begin
        for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
          if (event_valid[lane][slot]) begin
            logic       found;
            ppk_event_t got;
            got   = events[lane][slot];
            found = 1'b0;
            for (int index = 0; index < expected_count[lane] && !found; index++) begin
              if (!matched[lane][index] && (expected[lane][index] == got)) begin
                matched[lane][index] = 1'b1;
                found = 1'b1;
              end
            end
            if (!found) begin
              bad_events[lane]++;
              if (bad_events[lane] < 4) begin
                $display("  lane %0d unexpected event pos %0d len %0d rule %0h", lane, got.end_pos,
                         got.lit_len, got.rec.rule);
              end
            end
            if ((got.tag == last_tag[lane]) && (got.end_pos < last_pos[lane])) begin
              order_errors[lane]++;
            end
            last_tag[lane] = got.tag;
            last_pos[lane] = got.end_pos;
            received_count[lane]++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (event_hold > 0) begin
      event_hold <= event_hold - 1;
    end
  end

  // Find the rule store banks of a literal's records at the fanout
  function automatic logic [STORE_BANKS-1:0] record_banks(input logic [RULE_ADDR_W-1:0] rule_base,
                                                          input logic [REC_W-1:0] rec,
                                                          input logic [FANOUT_CNT_W-1:0] cnt);
    logic [STORE_BANKS-1:0] banks;
    logic [RULE_ADDR_W-1:0] word;
    int                     count;
    banks = '0;
    count = int'(rec[0]) + ((cnt > FANOUT_CNT_W'(FANOUT_MAX)) ? FANOUT_MAX : int'(cnt));
    for (int index = 0; 2 * index < count; index++) begin
      word = rule_base + RULE_ADDR_W'(rec >> 1) + RULE_ADDR_W'(index);
      banks[word[STORE_BANK_W-1:0]] = 1'b1;
    end
    return banks;
  endfunction

  // Watch every lane's flight queue, watermark, literal pairs and reads a step takes in
  for (genvar lane = 0; lane < LANES; lane++) begin : g_watch
    logic                                                  flight_ready;
    logic                                                  flight_valid;
    logic             [              5:0]                  flight_count;
    logic                                                  index_push;
    logic             [   INDEX_REQS-1:0]                  index_valid;
    logic             [   INDEX_REQS-1:0][STORE_BANKS-1:0] index_bank;
    logic                                                  word_push;
    logic             [   ITEM_WORDS-1:0]                  word_valid;
    logic             [   ITEM_WORDS-1:0][STORE_BANKS-1:0] word_bank;
    logic                                                  pair_push;
    logic             [              1:0]                  pair_present;
    ppk_verify_pick_t [              1:0]                  pair_pick;
    logic                                                  fanout_push;
    logic             [              1:0]                  fanout_present;
    logic             [              1:0]                  fanout_records;
    logic             [              1:0][      TAG_W-1:0] fanout_tag;
    logic             [              1:0][      POS_W-1:0] fanout_pos;
    logic             [              1:0][RULE_ADDR_W-1:0] fanout_base;
    logic             [              1:0][      REC_W-1:0] fanout_rec;
    logic             [              1:0][FANOUT_CNT_W-1:0] fanout_cnt;

    assign flight_ready = u_dut.g_lane[lane].u_lane.flight_ready;
    assign flight_valid = u_dut.g_lane[lane].u_lane.flight_valid;
    assign flight_count = 6'(u_dut.g_lane[lane].u_lane.flight_count_q);
    assign index_push = u_dut.g_lane[lane].u_lane.s4_valid_q &&
                        u_dut.g_lane[lane].u_lane.index_in_ready;
    assign index_valid = u_dut.g_lane[lane].u_lane.s4_req_valid_q;
    assign index_bank = u_dut.g_lane[lane].u_lane.s4_req_bank_q;
    assign word_push = u_dut.g_lane[lane].u_lane.fetch_valid &&
                       u_dut.g_lane[lane].u_lane.fetch_ready;
    assign word_valid = u_dut.g_lane[lane].u_lane.fetch_req_valid;
    assign word_bank = u_dut.g_lane[lane].u_lane.fetch_req_bank;
    assign pair_push = u_dut.g_lane[lane].u_lane.pair_valid &&
                       u_dut.g_lane[lane].u_lane.compare_load;
    assign pair_present = u_dut.g_lane[lane].u_lane.pair_present;
    assign pair_pick = u_dut.g_lane[lane].u_lane.pair_pick;
    assign fanout_push = u_dut.g_lane[lane].u_lane.compare_valid_q &&
                         (u_dut.g_lane[lane].u_lane.forward != '0) &&
                         u_dut.g_lane[lane].u_lane.fanout_in_ready;
    assign fanout_present = u_dut.g_lane[lane].u_lane.forward;
    assign fanout_records = u_dut.g_lane[lane].u_lane.has_records;
    assign fanout_tag = u_dut.g_lane[lane].u_lane.fanout_tag;
    assign fanout_pos = u_dut.g_lane[lane].u_lane.fanout_pos;
    assign fanout_base = u_dut.g_lane[lane].u_lane.fanout_rule_base;
    assign fanout_rec = u_dut.g_lane[lane].u_lane.fanout_rec;
    assign fanout_cnt = u_dut.g_lane[lane].u_lane.fanout_cnt;

    always @(posedge clk) begin
      logic             [STORE_BANKS-1:0] seen;
      logic                               clash;
      ppk_watermark_t                     mark;
      ppk_event_t                         first;
      ppk_verify_head_t                   older;
      ppk_verify_head_t                   newer;
      logic             [STORE_BANKS-1:0] older_banks;
      logic             [STORE_BANKS-1:0] newer_banks;

      // Track the flight queue
      if (32'(flight_count) > flight_max[lane]) begin
        flight_max[lane] = 32'(flight_count);
      end
      if (!flight_ready) begin
        flight_full[lane]++;
      end

      // Count marks past an unsent event, and marks that differ from the lane's with nothing in
      // flight
      mark  = track_watermark[lane];
      first = events[lane][0];
      if (event_valid[lane][0] && (first.tag == mark.tag) && (first.end_pos < mark.pos)) begin
        mark_errors[lane]++;
      end
      if (!flight_valid && (mark != lane_watermark[lane])) begin
        mark_errors[lane]++;
      end

      // Find two reads of one index or word item at one bank
      seen  = '0;
      clash = 1'b0;
      if (index_push) begin
        for (int req = 0; req < INDEX_REQS; req++) begin
          if (index_valid[req]) begin
            clash = clash || ((seen & index_bank[req]) != '0);
            seen  = seen | index_bank[req];
          end
        end
      end
      seen = '0;
      if (word_push) begin
        for (int req = 0; req < ITEM_WORDS; req++) begin
          if (word_valid[req]) begin
            clash = clash || ((seen & word_bank[req]) != '0);
            seen  = seen | word_bank[req];
          end
        end
      end

      // Count pairs across items and within one, and fanout pairs that share a bank, which only
      // a pair over two positions may do
      if (pair_push && (pair_present == 2'b11)) begin
        older = pair_pick[0].head;
        newer = pair_pick[1].head;
        if (older == newer) begin
          pairs_within[lane]++;
        end else begin
          pairs_across[lane]++;
        end
      end
      if (fanout_push && (fanout_present == 2'b11) && (fanout_records == 2'b11)) begin
        older_banks = record_banks(fanout_base[0], fanout_rec[0], fanout_cnt[0]);
        newer_banks = record_banks(fanout_base[1], fanout_rec[1], fanout_cnt[1]);
        if ((older_banks & newer_banks) != '0) begin
          if ((fanout_tag[0] == fanout_tag[1]) && (fanout_pos[0] == fanout_pos[1])) begin
            clash = 1'b1;
          end else begin
            pairs_straddle[lane]++;
          end
        end
      end
      if (clash) begin
        bank_clashes[lane]++;
      end
    end
  end

  // Count split items and shared word reads in lane 0, to show that those cases ran
  int unsigned walk_splits;
  int unsigned gather_splits;
  int unsigned shared_reads;

  // Count candidates without hits in lane 0 that the walk dropped, those that went on
  // because an older candidate was past the walk, and windows taken again while the empty item
  // that freed them was still on its way to the compare
  int unsigned walk_drops;
  int unsigned walk_passes;
  int unsigned window_retakes;
  logic [VERIFY_WINDOWS-1:0] empty_windows = '0;

  always @(posedge clk) begin
    if (u_dut.g_lane[0].u_lane.walk_drop) begin
      walk_drops++;
    end
    if (u_dut.g_lane[0].u_lane.window_alloc &&
        ((u_dut.g_lane[0].u_lane.window_next_onehot & empty_windows) != '0)) begin
      window_retakes++;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (u_dut.g_lane[0].u_lane.compare_done && u_dut.g_lane[0].u_lane.compare_present_q[slot] &&
          u_dut.g_lane[0].u_lane.compare_pick_q[slot].head.prefilter &&
          !u_dut.g_lane[0].u_lane.compare_pick_q[slot].literal.lookup) begin
        empty_windows[u_dut.g_lane[0].u_lane.compare_pick_q[slot].head.window] = 1'b0;
      end
    end
    if (u_dut.g_lane[0].u_lane.walk_release && !u_dut.g_lane[0].u_lane.walk_drop) begin
      walk_passes++;
      empty_windows[u_dut.g_lane[0].u_lane.walk_item.head.window] = 1'b1;
    end
    if (u_dut.g_lane[0].u_lane.u_walk.valid_q && u_dut.g_lane[0].u_lane.u_walk.out_ready &&
        !u_dut.g_lane[0].u_lane.u_walk.done) begin
      walk_splits++;
    end
    if (u_dut.g_lane[0].u_lane.u_gather.fire) begin
      if (!u_dut.g_lane[0].u_lane.u_gather.done) begin
        gather_splits++;
      end
      for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
        for (int index = 0; index < LITERAL_WORDS; index++) begin
          if (u_dut.g_lane[0].u_lane.u_gather.need[literal][index] &&
              !u_dut.g_lane[0].u_lane.u_gather.fresh[literal][index] &&
              u_dut.g_lane[0].u_lane.u_gather.take[literal]) begin
            shared_reads++;
          end
        end
      end
    end
  end

  task automatic check(input string name, input logic ok);
    if (ok) begin
      passed++;
      $display("  pass  %s", name);
    end else begin
      failed++;
      $display("  FAIL  %s", name);
    end
  endtask

  // Run every lane's items and compare with the brute-force events
  task automatic run_lanes(input string name, output int cycles);
    int unsigned    total_expected;
    int             timeout;
    logic           done;
    ppk_watermark_t mark;
    for (int lane = 0; lane < LANES; lane++) begin
      received_count[lane] = 0;
      bad_events[lane] = 0;
      order_errors[lane] = 0;
      last_pos[lane] = '0;
      last_tag[lane] = '0;
      flight_max[lane] = 0;
      flight_full[lane] = 0;
      mark_errors[lane] = 0;
      bank_clashes[lane] = 0;
      pairs_across[lane] = 0;
      pairs_within[lane] = 0;
      pairs_straddle[lane] = 0;
    end
    cycles  = 0;
    timeout = 0;

    // Release the lanes between clock edges, so that no lane process reads the new items in
    // the time step that writes them
    @(negedge clk);
    restart = 1'b0;
    @(posedge clk);

    // Keep the loop body free of locals: Icarus 13 repeats the rest of the task forever
    // after a break out of a loop body that declares a variable
    while (timeout < 2000) begin
      done = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        mark = track_watermark[lane];
        if ((item_next[lane] < item_count[lane]) || (mark.pos != POS_W'(BASE + PAYLOAD))) begin
          done = 1'b0;
        end
      end
      if (done && idle) begin
        break;
      end
      if (item_next[0] < item_count[0]) begin
        cycles++;
      end
      timeout = done ? timeout + 1 : 0;
      if (cycles > 200000) begin
        break;
      end
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      int         missing;
      ppk_event_t want;
      missing = 0;
      mark = track_watermark[lane];
      for (int index = 0; index < expected_count[lane]; index++) begin
        if (!matched[lane][index]) begin
          missing++;
          want = expected[lane][index];
          if (missing < 4) begin
            $display("  lane %0d missing event pos %0d len %0d", lane, want.end_pos, want.lit_len);
          end
        end
      end
      check($sformatf(
            "%s lane %0d: %0d events, %0d missing, %0d unexpected, %0d out of order",
            name,
            lane,
            expected_count[lane],
            missing,
            bad_events[lane],
            order_errors[lane]
            ),
            (missing == 0) && (bad_events[lane] == 0) && (order_errors[lane] == 0) &&
            (received_count[lane] == expected_count[lane]));
      check($sformatf("%s lane %0d watermark at the end", name, lane),
            (mark.pos == POS_W'(BASE + PAYLOAD)) && (mark.tag == TAG_W'(8 + lane)));
      check($sformatf("%s lane %0d watermark never passed an unsent event (%0d errors)", name,
                      lane, mark_errors[lane]), mark_errors[lane] == 0);
      if (!outside_limits) begin
        check($sformatf("%s lane %0d one read per bank in every item (%0d clashes)", name, lane,
                        bank_clashes[lane]), bank_clashes[lane] == 0);
      end
      $display("  %s lane %0d: %0d pairs across items, %0d within one, %0d over two positions on one bank, at most %0d in flight",
               name, lane, pairs_across[lane], pairs_within[lane], pairs_straddle[lane],
               flight_max[lane]);
    end
    check($sformatf("%s idle", name), idle);
    @(negedge clk);
    restart = 1'b1;
  endtask

  initial begin
    int cycles;
    int items_total;
    int unsigned shared_before;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    outside_limits = $test$plusargs("outside_limits");
    walk_splits = 0;
    walk_drops = 0;
    walk_passes = 0;
    window_retakes = 0;
    plant_stride = 0;
    gather_splits = 0;
    shared_reads = 0;
    void'($urandom(seed));
    rst_n = 1'b0;
    store_wr_valid = 1'b0;
    store_wr = '0;
    layout = '0;
    backpressure = 30;
    lane_gap = 20;
    passed = 0;
    failed = 0;
    restart = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      item_count[lane] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    event_hold = 0;
    plant_shared = 1'b0;
    $display("build ruleset");
    build_ruleset(24);
    choose_split();
    find_shared_pairs();
    $display("  ruleset built, loading the stores");
    layout[2].active = 1'b1;
    layout[2].key = key;
    layout[2].lit_base = LIT_ADDR_W'(LIT_BASE);
    layout[2].rule_base = RULE_ADDR_W'(RULE_BASE);
    layout[2].index_class = {class_layout(3), class_layout(2), class_layout(1), class_layout(0)};
    $display("  %0d literals, %0d unplaced, %0d rows with more, %0d shared words", lit_count,
             unplaced, overflow_rows, shared_words);
    $display("  %0d long-class columns", 1 << columns_log2[LEN_CLASS_LONG]);
    check("ruleset: at most 4 literals left out", unplaced <= (outside_limits ? 8 : 4));
    load_stores();
    check("store loaded", idle);

    $display("test: random lanes, every length class, one-byte and approximate items");
    for (int lane = 0; lane < LANES; lane++) begin
      build_lane(lane, -1, 1, 1);
    end
    run_lanes("mixed", cycles);
    check("mixed: the compare paired literals across items and within one",
          (pairs_across[0] + pairs_across[1] + pairs_across[2] + pairs_across[3] > 0) &&
          (pairs_within[0] + pairs_within[1] + pairs_within[2] + pairs_within[3] > 0));

    $display("test: one class per candidate, job tag change mid stream");
    for (int lane = 0; lane < LANES; lane++) begin
      build_lane(lane, -1, 0, 0);
    end
    run_lanes("single class", cycles);

    $display("test: %0d lanes on one payload, every class at every position", LANES);
    backpressure = 0;
    lane_gap = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      build_lane(lane, (lane == 0) ? -1 : 0, 2, 0);
    end
    items_total = item_count[0];
    run_lanes("same bank", cycles);
    $display(
        "  cycles per candidate with %0d lanes on one payload: %0d.%02d (%0d candidates, %0d cycles)",
        LANES, cycles / items_total, (100 * cycles / items_total) % 100, items_total, cycles);
    check("floor: at most 4 cycles per candidate", cycles <= 4 * items_total);

    $display("test: literals that share a word hit together, %0d such pairs in the ruleset",
             shared_count);
    backpressure = 30;
    lane_gap = 20;
    plant_shared = 1'b1;
    shared_before = shared_reads;
    for (int lane = 0; lane < LANES; lane++) begin
      build_lane(lane, -1, 2, 0);
    end
    plant_shared = 1'b0;
    run_lanes("shared words", cycles);
    check($sformatf("shared words: lane 0 read %0d shared words once", shared_reads - shared_before),
          shared_reads > shared_before);

    $display("test: a literal every 40 positions, candidates at every position, most without hits");
    backpressure = 0;
    lane_gap = 0;
    plant_stride = 40;
    walk_drops = 0;
    walk_passes = 0;
    window_retakes = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      build_lane(lane, -1, 2, 0);
    end
    plant_stride = 0;
    run_lanes("windows freed at the walk", cycles);
    check($sformatf("windows freed at the walk: lane 0 dropped %0d candidates without hits and passed %0d on behind older ones",
                    walk_drops, walk_passes), (walk_drops > 0) && (walk_passes > 0));
    check($sformatf("windows freed at the walk: lane 0 took %0d windows again before the empty item that freed them reached the compare",
                    window_retakes), window_retakes > 0);

    $display("test: events held for 600 cycles, one-byte and approximate items at every position");
    backpressure = 0;
    lane_gap = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      build_lane(lane, -1, 3, 2);
    end
    event_hold = 600;
    run_lanes("flight queue", cycles);
    for (int lane = 0; lane < LANES; lane++) begin
      check($sformatf("flight queue: lane %0d held 32 items and stopped its intake for %0d cycles",
                      lane, flight_full[lane]), (flight_max[lane] == 32) && (flight_full[lane] > 0));
    end

    $display("  lane 0: %0d walk items split past six hits, %0d gathered items split past four words",
             walk_splits, gather_splits);
    $display("  lane 0: %0d word reads shared", shared_reads);
    if (outside_limits) begin
      check("outside the limits: hit lists and word reads were split",
            (walk_splits > 0) && (gather_splits > 0));
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
