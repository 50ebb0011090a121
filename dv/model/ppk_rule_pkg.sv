// Ruleset description and image builder

package ppk_rule_pkg;

  typedef enum int {LIT_EXACT, LIT_NOCASE, LIT_APPROX} ppk_lit_kind_e;
  typedef enum int {LINK_AUTO, LINK_COUNTER, LINK_BITMAP, LINK_INTERVAL} ppk_link_form_e;

  // Limits of the ruleset format
  localparam int MAX_LITERALS = 8192;
  localparam int MAX_RULES = 4096;
  localparam int MAX_COMPONENTS = 16;
  localparam int MAX_EXACT_LEN = 64;
`ifdef PPK_REDUCED
  localparam int MAX_APPROX = 32;
`else
  localparam int MAX_APPROX = 64;
`endif
  localparam int MIN_APPROX_LEN = 4;
  localparam int MAX_APPROX_LEN = 32;
  localparam int MAX_RECORDS_PER_LIT = 8;
  localparam int MAX_GAP = 4095;
  localparam int MAX_ANCHOR = 65535;
  localparam int MAX_BITMAP_HORIZON = 63;
  localparam int MAX_EVENTS_PER_POS = 12;
  localparam int MAX_EXAMINED_PER_POS = 6;
  localparam int MAX_ITEMS_PER_POS = 3;
  localparam int MAX_LIT_WORDS_PER_POS = 4;
  localparam int MAX_RULE_WORDS_PER_POS = 6;
  localparam int MAX_TIED_PER_ROW = 8;
  localparam int MAX_TIED_ADJACENT = 12;
  localparam int MIN_ROWS_LOG2 = 1;
  localparam int MAX_ROWS_LOG2 = 11;
  localparam int MAX_ROWS = 2048;
  localparam int LEN_CLASSES = 4;
  localparam int FP_BYTES = 8;
  localparam int STORE_COLUMNS = 64;
  localparam int MAX_LIT_LINES = 64;
  localparam int MAX_RULE_LINES = 256;
  localparam int LIT_STORE_WORDS = 4096;
  localparam int RULE_STORE_WORDS = 16384;
  localparam int MAX_RECORDS = 2 * RULE_STORE_WORDS;
  localparam int KEY_TRIES = 64;
  localparam bit [31:0] KEY_STEP = 32'h9E37_79B9;
  localparam int IMAGE_VERSION = 4;
  localparam int PREFILTER_BUCKETS = 16;
  localparam int BUCKET_GROUPS = 7;
  localparam int MAX_RULESETS = 1024;
  localparam int FORM_COUNTER = 0;
  localparam int FORM_BITMAP = 1;
  localparam int FORM_INTERVAL = 2;
  localparam int KIND_CASE = 0;
  localparam int KIND_NOCASE = 1;
  localparam int KIND_APPROX = 2;

  // Kinds of record runs in the co-match table
  localparam int RUN_EXACT = 0;
  localparam int RUN_BYTE = 1;
  localparam int RUN_APPROX = 2;

  localparam int MAX_LIT_ALL = MAX_LITERALS + MAX_APPROX;
  localparam int MAX_RUNS = MAX_LITERALS + 256 + MAX_APPROX;

  // Icarus takes no arrays inside classes and no queue arguments, so every
  // variable-length store lives here at package scope and objects keep
  // offsets into it. Nothing is ever freed.
  byte unsigned ppk_byte_arena[$];

  // Component arena, filled by ppk_rule::add
  int ca_kind[$];
  string ca_text[$];
  int ca_bytes[$];
  int ca_gap_min[$];
  int ca_gap_max[$];
  int ca_class_en[$];
  int ca_class_id[$];
  int ca_form[$];
  int ca_offset[$];
  int ca_depth[$];
  int ca_within[$];
  int ca_nocase[$];
  int ca_next[$];

  // Rule entries, filled by ppk_ruleset::add
  int re_id[$];
  int re_head[$];
  int re_count[$];
  int re_next[$];

  // Compiled rules, components and literals of built rulesets
  int cr_id[$];
  int cr_first[$];
  int cr_count[$];
  int cc_lit[$];
  int cc_rule[$];
  int cc_k[$];
  int cc_gap_min[$];
  int cc_gap_max[$];
  int cc_class_en[$];
  int cc_class_id[$];
  int cc_form[$];
  int cc_offset[$];
  int cc_depth[$];
  int cc_within[$];
  int lt_kind[$];
  int lt_len[$];
  int lt_off[$];
  int lt_nocase[$];
  int lt_records[$];
  int lt_bytes[$];

  // Decoder tables and forced index rows per ruleset
  bit [15:0] rs_class_table[MAX_RULESETS][256];
  int rs_fold_table[MAX_RULESETS][256];
  int rs_force_rows[MAX_RULESETS][LEN_CLASSES];
  int rs_rows_log2[MAX_RULESETS][LEN_CLASSES];
  int rs_columns_log2[MAX_RULESETS][LEN_CLASSES];
  int rs_first_column[MAX_RULESETS][LEN_CLASSES];
  int rs_allocated = 0;

  // Compile scratch: component lists per literal, records, prefilter
  int sc_list[$];
  int sc_lit_hash_head[16384];
  int sc_lit_hash_next[MAX_LIT_ALL];
  int sc_comp_head[MAX_LIT_ALL];
  int sc_comp_tail[MAX_LIT_ALL];
  int sc_comp_next[MAX_RULES * MAX_COMPONENTS];
  bit sc_rule_seen[MAX_RULES];
  int sc_lit_first_rec[MAX_LIT_ALL];
  int sc_lit_nrec[MAX_LIT_ALL];
  int sc_lit_run[MAX_LIT_ALL];
  int sc_byte_rec_first[256];
  int sc_byte_rec_count[256];
  int sc_byte_run[256];
  int sc_rec_comp[MAX_RECORDS];
  int sc_one_bytes[$];
  int sc_degree[MAX_RUNS];
  int sc_order_count[257];
  bit [127:0] sc_prefilter[256];
  bit [127:0] sc_pair_used[256];
  int sc_pair[FP_BYTES];
  int sc_bucket_len_min[PREFILTER_BUCKETS];
  int sc_bucket_literals[PREFILTER_BUCKETS];
  int sc_bucket_first[LEN_CLASSES + 1];
  int sc_group_literals[BUCKET_GROUPS];
  int sc_group_count[BUCKET_GROUPS];
  int sc_group_first[BUCKET_GROUPS + 1];
  real sc_group_firing[BUCKET_GROUPS][PREFILTER_BUCKETS + 1];
  int sc_lit_bucket[MAX_LIT_ALL];

  // Index scratch, by literal
  int ix_class[MAX_LITERALS];
  bit [63:0] ix_last8[MAX_LITERALS];
  bit [63:0] ix_tie[MAX_LITERALS];
  bit [23:0] ix_fp[MAX_LITERALS];
  int ix_home[MAX_LITERALS];
  int ix_row[MAX_LITERALS];
  int ix_granule[MAX_LITERALS];
  int ix_word_run[MAX_LITERALS];
  int ix_run_next[MAX_LITERALS];

  bit [63:0] ix_key[MAX_LITERALS];
  int ix_group[MAX_LITERALS];
  int wk_entries[LEN_CLASSES];
  int wk_base_rows[LEN_CLASSES];
  int rd_set[8];
  int rd_count;
  int sc_pair_count[65536];

  // Index rows of the four classes, four entries each
  int rw_fill[LEN_CLASSES * MAX_ROWS];
  bit rw_more[LEN_CLASSES * MAX_ROWS];
  int rw_entry[LEN_CLASSES * MAX_ROWS * 4];
  int rw_s2[MAX_ROWS];

  // Word runs of classes 2 and 3 and their conflicts
  int wr_count;
  int wr_class[MAX_LITERALS];
  int wr_head[MAX_LITERALS];
  int wr_granules[MAX_LITERALS];
  int wr_order[MAX_LITERALS];
  int wr_start[MAX_LITERALS];
  int wr_conf_head[MAX_LITERALS];
  int wr_degree[MAX_LITERALS];
  bit [255:0] lw_word[LIT_STORE_WORDS];

  // Placement check scratch, read back from an image
  bit [255:0] ck_word[LIT_STORE_WORDS];
  bit ck_present[LEN_CLASSES];
  int ck_bucket_first[LEN_CLASSES + 1];
  int ck_rows_log2[LEN_CLASSES];
  int ck_columns_log2[LEN_CLASSES];
  int ck_first_column[LEN_CLASSES];
  bit [63:0] ck_share_mask;
  int ck_row_word;
  int ck_set_first[8];
  int ck_set_last[8];
  bit [23:0] ck_set_fp[8];
  int wr_conf_other[$];
  int wr_conf_next[$];

  // Grouping tables keyed by a hash
  int gp_head[16384];
  int gp_next[MAX_LITERALS];
  int gp_count[MAX_LITERALS];
  int gp_first[MAX_LITERALS];
  int gp_mask[MAX_LITERALS];
  int gp_member_head[MAX_LITERALS];
  int gp_member_tail[MAX_LITERALS];
  int gp_member_next[MAX_LITERALS];
  int gl_rep[32];
  int gl_count[4];
  int gl_pick[4];
  int gl_words[32];

  // Co-match table, filled by the builder and by the placement check
  int ct_count_runs;
  int ct_kind[MAX_RUNS];
  int ct_off[MAX_RUNS];
  int ct_len[MAX_RUNS];
  int ct_nocase[MAX_RUNS];
  int ct_byte[MAX_RUNS];
  int ct_first[MAX_RUNS];
  int ct_records[MAX_RUNS];
  int ct_hash[MAX_RUNS];
  int ct_edge_head[MAX_RUNS];
  int ct_order[MAX_RUNS];
  int ct_group_records[MAX_RUNS];
  int ct_group_words[MAX_RUNS];
  bit [63:0] ct_columns[MAX_RUNS];
  int ct_bytes[$];
  int ct_edge_other[$];
  int ct_edge_next[$];
  int cm_fold[256];
  int cm_hash_head[16384];
  int cm_hash_next[MAX_RUNS];
  int cm_byte_run[256];
  int cm_dp[70 * 70];
  bit cm_slot_used[MAX_RECORDS];

  // Keyed bytes and fingerprint terms of the last key asked for
  bit [31:0] kt_key;
  bit kt_ready = 0;
  bit [7:0] kt_mix[8 * 256];
  bit [23:0] kt_term[8 * 256];
  bit kt_tables_ready = 0;
  bit [7:0] kt_sbox[256];
  bit [23:0] kt_term_of[8 * 256];

  // Byte groups of the class-3 tie test, per rows log2 and byte 4 to 7 back
  bit tie_ready[MAX_ROWS_LOG2 + 1];
  int tie_group[(MAX_ROWS_LOG2 + 1) * 4 * 256];
  int tie_base[(MAX_ROWS_LOG2 + 1) * 4 * 256];
  int tie_vector[256];

  class ppk_bytes;
    int base;
    int length;
    int capacity;

    function new();
      base = 0;
      length = 0;
      capacity = 0;
    endfunction

    function int size();
      return length;
    endfunction

    function byte unsigned get(int i);
      return ppk_byte_arena[base + i];
    endfunction

    function void set(int i, byte unsigned value);
      ppk_byte_arena[base + i] = value;
    endfunction

    function void clear();
      length = 0;
    endfunction

    // Grow in place when the buffer is the last one in the arena, else move it
    function void reserve(int need);
      int new_capacity;
      int new_base;
      if (need <= capacity) return;
      if (base + capacity == ppk_byte_arena.size() && capacity > 0) begin
        new_capacity = need > 2 * capacity ? need : 2 * capacity;
        for (int i = capacity; i < new_capacity; i++) ppk_byte_arena.push_back(0);
        capacity = new_capacity;
        return;
      end
      new_capacity = need > 64 ? need : 64;
      if (new_capacity < 2 * capacity) new_capacity = 2 * capacity;
      new_base = ppk_byte_arena.size();
      for (int i = 0; i < new_capacity; i++) ppk_byte_arena.push_back(0);
      for (int i = 0; i < length; i++) ppk_byte_arena[new_base + i] = ppk_byte_arena[base + i];
      base = new_base;
      capacity = new_capacity;
    endfunction

    function void push(byte unsigned value);
      if (length == capacity) this.reserve(length + 1);
      ppk_byte_arena[base + length] = value;
      length++;
    endfunction

    function void push_string(string text);
      int n;
      n = text.len();
      this.reserve(length + n);
      for (int i = 0; i < n; i++) ppk_byte_arena[base + length + i] = text[i];
      length += n;
    endfunction

    function void append(ppk_bytes other, int first, int count);
      this.reserve(length + count);
      for (int i = 0; i < count; i++) ppk_byte_arena[base + length + i] = other.get(first + i);
      length += count;
    endfunction

    // Drop bytes from the front without copying
    function void drop_front(int count);
      base += count;
      length -= count;
      capacity -= count;
    endfunction
  endclass

  class ppk_component;
    ppk_lit_kind_e kind;
    string text;
    ppk_bytes bytes;
    int gap_min;
    int gap_max;
    bit class_en;
    int class_id;
    ppk_link_form_e form;
    int offset;
    int depth;
    int within_limit;
    bit nocase;

    function new(ppk_lit_kind_e kind, string text, int gap_min = 0, int gap_max = 0);
      this.kind = kind;
      this.text = text;
      this.bytes = null;
      this.gap_min = gap_min;
      this.gap_max = gap_max;
      this.class_en = 0;
      this.class_id = 0;
      this.form = LINK_AUTO;
      this.offset = 0;
      this.depth = 0;
      this.within_limit = 0;
      this.nocase = 0;
    endfunction
  endclass

  class ppk_rule;
    int id;
    int head;
    int tail;
    int count;

    function new(int id);
      this.id = id;
      head = -1;
      tail = -1;
      count = 0;
    endfunction

    // Copy the component into the arena, so set its fields before the call
    function void add(ppk_component c);
      int index;
      string text;
      ppk_bytes data;
      index = ca_kind.size();
      text = c.text;
      data = c.bytes;
      ca_kind.push_back(int'(c.kind));
      ca_text.push_back(text);
      ca_bytes.push_back(-1);
      if (data != null) begin
        ca_bytes[index] = lt_bytes.size();
        ca_text[index] = "";
        for (int i = 0; i < data.size(); i++) lt_bytes.push_back(data.get(i));
        lt_bytes.push_back(0);
        ca_bytes[index] = ca_bytes[index] | (data.size() << 24);
      end
      ca_gap_min.push_back(c.gap_min);
      ca_gap_max.push_back(c.gap_max);
      ca_class_en.push_back(c.class_en);
      ca_class_id.push_back(c.class_id);
      ca_form.push_back(int'(c.form));
      ca_offset.push_back(c.offset);
      ca_depth.push_back(c.depth);
      ca_within.push_back(c.within_limit);
      ca_nocase.push_back(c.nocase);
      ca_next.push_back(-1);
      if (tail >= 0) ca_next[tail] = index;
      else head = index;
      tail = index;
      count++;
    endfunction

    function int num_comps();
      return count;
    endfunction
  endclass

  // Literal bytes of arena component i, returned through sc_list
  function automatic int comp_literal(int i);
    string text;
    int n;
    int first;
    sc_list.delete();
    if (ca_bytes[i] >= 0) begin
      // Take the offset by subtraction, because Verilator drops a 24-bit mask on a queue
      // index and then reads past the end of lt_bytes, which returns zeros
      n = ca_bytes[i] >> 24;
      first = ca_bytes[i] - (n << 24);
      for (int j = 0; j < n; j++) sc_list.push_back(lt_bytes[first + j]);
      return n;
    end
    text = ca_text[i];
    n = text.len();
    for (int j = 0; j < n; j++) sc_list.push_back(text[j]);
    return n;
  endfunction

  function automatic bit [11:0] index_hash(bit [31:0] value, int len_class, bit [31:0] key);
    bit [31:0] mixed;
    mixed = value ^ key ^ (32'(len_class) << 30);
    return mixed[11:0] ^ mixed[23:12] ^ {4'd0, mixed[31:24]} ^ {mixed[7:0], 4'd0};
  endfunction

  function automatic bit [7:0] pair_index(bit [7:0] previous, bit [7:0] current);
    return current ^ {previous[4:0], previous[7:5]};
  endfunction

  function automatic int len_class_of(int length);
    if (length == 2) return 0;
    if (length == 3) return 1;
    if (length < FP_BYTES) return 2;
    return 3;
  endfunction

  // Bucket group of a literal length: class 0, class 1, lengths 4 to 7, then class 3.
  // A bucket of group g tests g + 1 pairs.
  function automatic int bucket_group_of(int length);
    if (length < FP_BYTES) return length - 2;
    return BUCKET_GROUPS - 1;
  endfunction

  // First bucket group of a length class, BUCKET_GROUPS for c = 4
  function automatic int class_first_group(int len_class);
    if (len_class < 3) return len_class;
    return len_class == 3 ? BUCKET_GROUPS - 1 : BUCKET_GROUPS;
  endfunction

  // Firings per KiB of random bytes that the split expects of a group's literals over
  // its buckets, each bucket taking an even share
  function automatic real group_firing(int literals, int group, int buckets);
    real cleared;
    if (literals == 0) return 0.0;
    cleared = 1.0 - $pow(255.0 / 256.0, real'(literals) / real'(buckets));
    return 1024.0 * real'(buckets) * $pow(cleared, real'(group + 1));
  endfunction

  function automatic bit [3:0] mix_sbox(bit [3:0] value);
    case (value)
      4'h0: return 4'hC;
      4'h1: return 4'h5;
      4'h2: return 4'h6;
      4'h3: return 4'hB;
      4'h4: return 4'h9;
      4'h5: return 4'h0;
      4'h6: return 4'hA;
      4'h7: return 4'hD;
      4'h8: return 4'h3;
      4'h9: return 4'hE;
      4'hA: return 4'hF;
      4'hB: return 4'h8;
      4'hC: return 4'h4;
      4'hD: return 4'h7;
      4'hE: return 4'h1;
      default: return 4'h2;
    endcase
  endfunction

  // Keyed byte j back
  function automatic bit [7:0] mix_byte(bit [7:0] value, int back, bit [31:0] key);
    bit [7:0] keyed;
    keyed = value ^ key[8 * (back % 4) +: 8] ^ (back >= 4 ? 8'h9E : 8'h00);
    return {mix_sbox(keyed[7:4]), mix_sbox(keyed[3:0])};
  endfunction

  function automatic bit [7:0] gf_times2(bit [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  // Fingerprint term {s, a s, a^2 s}, a = 2^back
  function automatic bit [23:0] fp_term(bit [7:0] mixed, int back);
    bit [7:0] once;
    bit [7:0] twice;
    once = mixed;
    for (int i = 0; i < back; i++) once = gf_times2(once);
    twice = once;
    for (int i = 0; i < back; i++) twice = gf_times2(twice);
    return {mixed, once, twice};
  endfunction

  function automatic bit [23:0] rotl24(bit [23:0] value, int count);
    bit [47:0] doubled;
    doubled = {value, value} << (count % 24);
    return doubled[47:24];
  endfunction

  function automatic bit [23:0] fp_finish(bit [23:0] terms, int count, bit [31:0] key);
    bit [23:0] y;
    y = terms ^ rotl24(key[23:0], count);
    for (int i = 0; i < 6; i++) y[4 * i +: 4] = mix_sbox(y[4 * i +: 4]);
    return y ^ rotl24(y, 7) ^ rotl24(y, 13);
  endfunction

  // Fingerprint of the last count folded bytes, byte j back in last8[8j+7:8j]
  function automatic bit [23:0] fingerprint(bit [63:0] last8, int count, bit [31:0] key);
    bit [23:0] terms;
    terms = 0;
    for (int j = 0; j < count; j++) terms ^= fp_term(mix_byte(last8[8 * j +: 8], j, key), j);
    return fp_finish(terms, count, key);
  endfunction

  function automatic bit [31:0] long_value(bit [31:0] low_four, bit [31:0] mixed_upper);
    return low_four ^ mixed_upper;
  endfunction

  function automatic bit [31:0] class_value(int len_class, bit [63:0] last8, bit [31:0] key);
    bit [31:0] upper;
    if (len_class == 0) return {16'd0, last8[15:0]};
    if (len_class == 1) return {8'd0, last8[23:0]};
    if (len_class == 2) return last8[31:0];
    for (int j = 4; j < 8; j++) upper[8 * (j - 4) +: 8] = mix_byte(last8[8 * j +: 8], j, key);
    return long_value(last8[31:0], upper);
  endfunction

  function automatic int class_row(int len_class, bit [63:0] last8, bit [31:0] key, int rows_log2);
    return int'(index_hash(class_value(len_class, last8, key), len_class, key)) & ((1 << rows_log2) - 1);
  endfunction

  // Table the keyed bytes and terms of one key, which the builder asks for many times
  function automatic void key_tables(bit [31:0] key);
    bit [7:0] key_byte;
    if (kt_ready && kt_key == key) return;
    if (!kt_tables_ready) begin
      for (int v = 0; v < 256; v++) kt_sbox[v] = mix_byte(v, 0, 0);
      for (int j = 0; j < 8; j++)
        for (int v = 0; v < 256; v++) kt_term_of[256 * j + v] = fp_term(v, j);
      kt_tables_ready = 1;
    end
    for (int j = 0; j < 8; j++) begin
      key_byte = key[8 * (j % 4) +: 8] ^ (j >= 4 ? 8'h9E : 8'h00);
      for (int v = 0; v < 256; v++) begin
        kt_mix[256 * j + v] = kt_sbox[v ^ key_byte];
        kt_term[256 * j + v] = kt_term_of[256 * j + kt_mix[256 * j + v]];
      end
    end
    kt_key = key;
    kt_ready = 1;
  endfunction

  function automatic bit [23:0] fingerprint_fast(bit [63:0] last8, int count, bit [31:0] key);
    bit [23:0] terms;
    key_tables(key);
    terms = 0;
    for (int j = 0; j < count; j++) terms ^= kt_term[256 * j + last8[8 * j +: 8]];
    return fp_finish(terms, count, key);
  endfunction

  function automatic int class_row_fast(int len_class, bit [63:0] last8, bit [31:0] key, int rows_log2);
    bit [31:0] value;
    if (len_class < 3) return class_row(len_class, last8, key, rows_log2);
    key_tables(key);
    for (int j = 4; j < 8; j++) value[8 * (j - 4) +: 8] = kt_mix[256 * j + last8[8 * j +: 8]];
    value = long_value(last8[31:0], value);
    return int'(index_hash(value, 3, key)) & ((1 << rows_log2) - 1);
  endfunction

  // Row term of keyed byte 4 to 7 back
  function automatic int tie_term(int value, int back, int key_byte, int rows_log2);
    bit [7:0] keyed;
    bit [7:0] mixed;
    keyed = 8'(value) ^ 8'(key_byte) ^ 8'h9E;
    mixed = {mix_sbox(keyed[7:4]), mix_sbox(keyed[3:0])};
    return int'(index_hash(32'(mixed) << (8 * (back - 4)), 0, 0)) & ((1 << rows_log2) - 1);
  endfunction

  // Group the byte values whose row term differs by a constant under every key byte.
  // The term depends on the byte XOR the key byte only, so two bytes are grouped when
  // their difference lies in the subspace of differences that shift the term by a
  // constant, and each group is named by its smallest member.
  function automatic void tie_prepare(int rows_log2);
    int base;
    int shift;
    bit steady;
    if (tie_ready[rows_log2]) return;
    for (int back = 4; back < 8; back++) begin
      base = (rows_log2 * 4 + back - 4) * 256;
      for (int y = 0; y < 256; y++) tie_vector[y] = tie_term(y, back, 0, rows_log2);
      for (int x = 0; x < 256; x++) begin
        tie_base[base + x] = tie_vector[x];
        tie_group[base + x] = x;
      end
      for (int d = 1; d < 256; d++) begin
        shift = tie_vector[0] ^ tie_vector[d];
        steady = 1;
        for (int y = 1; y < 256 && steady; y++) if ((tie_vector[y] ^ tie_vector[y ^ d]) != shift) steady = 0;
        if (!steady) continue;
        for (int x = 0; x < 256; x++) if ((x ^ d) < tie_group[base + x]) tie_group[base + x] = x ^ d;
      end
    end
    tie_ready[rows_log2] = 1;
  endfunction

  // Two literals of one class are tied exactly when their identities are equal. Bits
  // [11:0] hold the row offset that no key changes, and the bits above name the family
  // whose rows the key moves together.
  function automatic bit [63:0] tie_id(int len_class, bit [63:0] last8, int rows_log2);
    bit [63:0] id;
    int offset;
    int base;
    id = 0;
    if (len_class < 3) begin
      id[11:0] = index_hash(class_value(len_class, last8, 0), len_class, 0) & ((1 << rows_log2) - 1);
      return id;
    end
    tie_prepare(rows_log2);
    offset = int'(index_hash(last8[31:0], 3, 0));
    for (int back = 4; back < 8; back++) begin
      base = (rows_log2 * 4 + back - 4) * 256;
      offset ^= tie_base[base + last8[8 * back +: 8]];
      id[16 + 8 * (back - 4) +: 8] = tie_group[base + last8[8 * back +: 8]];
    end
    id[11:0] = offset & ((1 << rows_log2) - 1);
    return id;
  endfunction

  `include "ppk_rule_comatch.svh"

  class ppk_ruleset;
    bit [31:0] key;
    bit [31:0] used_key;
    ppk_bytes image;
    int lit_word_count;
    int rule_word_count;
    int lit_line_count;
    int rule_line_count;
    int index;
    int rule_head;
    int rule_tail;
    int rule_count;
    int cr_base;
    int cr_size;
    int cc_base;
    int lt_base;
    int lt_size;
    int exact_count;
    int approx_count;
    int record_count;
    int max_span;
    bit has_counter;

    // Header column of every class's share when set, which breaks the image for the
    // placement check's own test
    int fault_share_column;

    // Worst counts at one position of the last build
    int examined_most;
    int items_most;
    int lit_words_most;
    int rule_words_most;
    int events_most;
    int approx_most;
    int approx_records_most;
    int approx_words_most;
    int tied_most;
    int adjacent_most;
    int tail_most_value;
    int pair_most_value;

    function new(bit [31:0] key = 32'h1234_5678);
      this.key = key;
      used_key = key;
      image = new();
      lit_word_count = 0;
      rule_word_count = 0;
      lit_line_count = 0;
      rule_line_count = 0;
      rule_head = -1;
      rule_tail = -1;
      rule_count = 0;
      fault_share_column = -1;
      index = rs_allocated;
      if (rs_allocated >= MAX_RULESETS) $fatal(1, "ppk_ruleset: more than %0d rulesets", MAX_RULESETS);
      rs_allocated++;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        rs_force_rows[index][c] = 0;
        rs_rows_log2[index][c] = 0;
        rs_columns_log2[index][c] = 0;
        rs_first_column[index][c] = 0;
      end
      for (int b = 0; b < 256; b++) begin
        bit [15:0] bits;
        bits = 16'h8000;
        if (b >= "0" && b <= "9") bits[0] = 1;
        if ((b >= "a" && b <= "z") || (b >= "A" && b <= "Z")) bits[1] = 1;
        if (b == " " || (b >= 9 && b <= 13)) bits[2] = 1;
        if (b >= 8'h20 && b <= 8'h7E) bits[3] = 1;
        rs_class_table[index][b] = bits;
        rs_fold_table[index][b] = (b >= "A" && b <= "Z") ? b + 32 : b;
      end
    endfunction

    function void set_byte_class(int value, bit [15:0] bits);
      rs_class_table[index][value] = bits;
    endfunction

    function bit [15:0] byte_class(int value);
      return rs_class_table[index][value];
    endfunction

    function void set_fold(int value, int folded);
      rs_fold_table[index][value] = folded;
    endfunction

    function int fold(int value);
      return rs_fold_table[index][value];
    endfunction

    function void set_key(bit [31:0] value);
      key = value;
    endfunction

    // Fix a class's index rows, 0 to let the builder choose
    function void set_rows_log2(int len_class, int rows_log2);
      rs_force_rows[index][len_class] = rows_log2;
    endfunction

    // Record the rule as it is now, so add its components first
    function void add(ppk_rule r);
      int entry;
      entry = re_id.size();
      re_id.push_back(r.id);
      re_head.push_back(r.head);
      re_count.push_back(r.count);
      re_next.push_back(-1);
      if (rule_tail >= 0) re_next[rule_tail] = entry;
      else rule_head = entry;
      rule_tail = entry;
      rule_count++;
    endfunction

    function int num_rules();
      return rule_count;
    endfunction

    // Results of the last build
    function int lit_words();
      return lit_word_count;
    endfunction

    function int rule_words();
      return rule_word_count;
    endfunction

    function int lit_lines();
      return lit_line_count;
    endfunction

    function int rule_lines();
      return rule_line_count;
    endfunction

    function bit [31:0] key_used();
      return used_key;
    endfunction

    function bit class_present(int len_class);
      return rs_rows_log2[index][len_class] > 0;
    endfunction

    function int class_rows_log2(int len_class);
      return rs_rows_log2[index][len_class];
    endfunction

    function int class_columns_log2(int len_class);
      return rs_columns_log2[index][len_class];
    endfunction

    function int class_first_column(int len_class);
      return rs_first_column[index][len_class];
    endfunction

    // Literal region word of a class's index row
    function int row_word(int len_class, int row);
      int b;
      b = rs_columns_log2[index][len_class];
      return (row >> b) * STORE_COLUMNS + rs_first_column[index][len_class] + (row & ((1 << b) - 1));
    endfunction

    function int index_row(bit [31:0] value, int len_class);
      return int'(index_hash(value, len_class, used_key)) & ((1 << rs_rows_log2[index][len_class]) - 1);
    endfunction

    // Home row of folded bytes ending at a position, byte j back in last8[8j+7:8j]
    function int class_row_of(int len_class, bit [63:0] last8);
      return class_row(len_class, last8, used_key, rs_rows_log2[index][len_class]);
    endfunction

    function bit [23:0] fingerprint_of(bit [63:0] last8, int count);
      return fingerprint(last8, count, used_key);
    endfunction

    function int image_size();
      ppk_bytes data;
      data = image;
      return data.size();
    endfunction

    function byte unsigned image_byte(int i);
      ppk_bytes data;
      data = image;
      return data.get(i);
    endfunction

    function bit [255:0] image_beat(int beat);
      bit [255:0] data;
      ppk_bytes bytes;
      int first;
      bytes = image;
      first = bytes.base + 32 * beat;
      for (int i = 0; i < 32; i++) data[8 * i +: 8] = ppk_byte_arena[first + i];
      return data;
    endfunction

    // Beat numbers of the image sections
    function int decoder_beat();
      return 1;
    endfunction

    function int prefilter_beat();
      return 65;
    endfunction

    function int approx_beat();
      return 193;
    endfunction

    function int lit_beat();
      return 193 + 2 * approx_count;
    endfunction

    function int rule_beat();
      return this.lit_beat() + lit_word_count;
    endfunction

    function bit [63:0] decoder_entry(int value);
      bit [255:0] beat;
      beat = this.image_beat(this.decoder_beat() + value / 4);
      return beat[64 * (value % 4) +: 64];
    endfunction

    function bit [127:0] prefilter_entry(int i);
      bit [255:0] beat;
      beat = this.image_beat(this.prefilter_beat() + i / 2);
      return beat[128 * (i % 2) +: 128];
    endfunction

    function bit [127:0] record(int i);
      bit [255:0] beat;
      beat = this.image_beat(this.rule_beat() + i / 2);
      return beat[128 * (i % 2) +: 128];
    endfunction

    function bit [63:0] index_entry(int len_class, int row, int slot);
      bit [255:0] beat;
      beat = this.image_beat(this.lit_beat() + this.row_word(len_class, row));
      return beat[64 * slot +: 64];
    endfunction

    // Compiled view for the reference model
    function int num_compiled_rules();
      return cr_size;
    endfunction

    function string build();
      string message;
      message = this.compile();
      if (message != "") return message;
      message = this.place_records();
      if (message != "") return message;
      message = this.prepare_index();
      if (message != "") return message;
      message = this.check_record_counts();
      if (message != "") return message;
      message = this.try_keys();
      if (message != "") return message;
      this.build_prefilter();
      this.write_image();
      return this.check_placement();
    endfunction

    `include "ppk_rule_compile.svh"
    `include "ppk_rule_index.svh"
    `include "ppk_rule_place.svh"
    `include "ppk_rule_image.svh"
    `include "ppk_rule_check.svh"
  endclass

endpackage
