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
  localparam int MAX_LIT_WORDS_PER_POS = 2;
  localparam int MAX_RULE_WORDS_PER_POS = 6;
  localparam int SPAN_CHECKED_LEN = 40;
  localparam int ONE_WORD_LEN = 32;
  localparam int MAX_ROWS_LOG2 = 11;
  localparam int LIT_STORE_WORDS = 4096;
  localparam int RULE_STORE_WORDS = 16384;
  localparam int MAX_RULESETS = 1024;
  localparam int FORM_COUNTER = 0;
  localparam int FORM_BITMAP = 1;
  localparam int FORM_INTERVAL = 2;
  localparam int KIND_CASE = 0;
  localparam int KIND_NOCASE = 1;
  localparam int KIND_APPROX = 2;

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

  // Decoder tables per ruleset
  bit [15:0] rs_class_table[MAX_RULESETS][256];
  int rs_fold_table[MAX_RULESETS][256];
  int rs_allocated = 0;

  // Builder scratch
  int sc_lit_of_comp[$];
  int sc_rec_comp[$];
  int sc_rec_rule[$];
  int sc_rec_k[$];
  int sc_rec_last[$];
  int sc_lit_first_rec[MAX_LITERALS + MAX_APPROX];
  int sc_lit_nrec[MAX_LITERALS + MAX_APPROX];
  int sc_lit_hash_head[16384];
  int sc_lit_hash_next[MAX_LITERALS + MAX_APPROX];
  int sc_lit_slot[MAX_LITERALS + MAX_APPROX];
  int sc_byte_rec_first[256];
  int sc_byte_rec_count[256];
  int sc_row_of[MAX_LITERALS];
  int sc_row_fill[2048];
  bit [63:0] sc_index[2048 * 4];
  bit [127:0] sc_prefilter[256];
  int sc_bucket_len_min[16];
  int sc_lit_area[$];
  int sc_list[$];
  int sc_dp[66 * 34];
  int sc_lit_granule[MAX_LITERALS + MAX_APPROX];

  // Per-position scratch: class 0 groups by two folded tail bytes, class 1 and 2
  // groups by three in a chained table, one-byte lists by folded byte
  int sc_pair_count[65536];
  int sc_pair_rule_words[65536];
  int sc_tail_head[16384];
  int sc_tail_key[$];
  int sc_tail_count[$];
  int sc_tail_lit_words[$];
  int sc_tail_rule_words[$];
  int sc_tail_next[$];
  int sc_fold_one[256];
  int sc_fold_one_words[256];

  // Byte buffer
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
    return length == 2 ? 0 : (length == 3 ? 1 : 2);
  endfunction

  // Edit distance with a free leading part on either side, compared from the end
  function automatic int suffix_distance(int a_off, int a_len, int b_off, int b_len, int rs_index);
    int best;
    int cost;
    int a_byte;
    int b_byte;
    for (int i = 0; i <= a_len; i++) sc_dp[i * 34] = i;
    for (int j = 0; j <= b_len; j++) sc_dp[j] = j;
    for (int i = 1; i <= a_len; i++) begin
      for (int j = 1; j <= b_len; j++) begin
        a_byte = rs_fold_table[rs_index][lt_bytes[a_off + a_len - i]];
        b_byte = rs_fold_table[rs_index][lt_bytes[b_off + b_len - j]];
        cost = sc_dp[(i - 1) * 34 + j - 1] + (a_byte != b_byte);
        if (sc_dp[(i - 1) * 34 + j] + 1 < cost) cost = sc_dp[(i - 1) * 34 + j] + 1;
        if (sc_dp[i * 34 + j - 1] + 1 < cost) cost = sc_dp[i * 34 + j - 1] + 1;
        sc_dp[i * 34 + j] = cost;
      end
    end
    best = 1000;
    for (int j = 0; j <= b_len; j++) if (sc_dp[a_len * 34 + j] < best) best = sc_dp[a_len * 34 + j];
    for (int i = 0; i <= a_len; i++) if (sc_dp[i * 34 + b_len] < best) best = sc_dp[i * 34 + b_len];
    return best;
  endfunction

  class ppk_ruleset;
    bit [31:0] key;
    ppk_bytes image;
    int lit_words;
    int rule_words;
    int index_rows_log2;
    int index;
    int rule_head;
    int rule_tail;
    int rule_count;
    int cr_base;
    int cr_size;
    int lt_base;
    int lt_size;
    int exact_count;
    int approx_count;
    int record_count;
    int max_span;
    bit has_counter;

    function new(bit [31:0] key = 32'h1234_5678);
      this.key = key;
      image = new();
      lit_words = 0;
      rule_words = 0;
      index_rows_log2 = -1;
      rule_head = -1;
      rule_tail = -1;
      rule_count = 0;
      index = rs_allocated;
      if (rs_allocated >= MAX_RULESETS) $fatal(1, "ppk_ruleset: more than %0d rulesets", MAX_RULESETS);
      rs_allocated++;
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
      bytes = image;
      for (int i = 0; i < 32; i++) data[8 * i +: 8] = bytes.get(32 * beat + i);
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
      return this.lit_beat() + lit_words;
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

    function bit [11:0] index_row(bit [31:0] value, int len_class);
      return index_hash(value, len_class, key) & ((1 << index_rows_log2) - 1);
    endfunction

    // Compiled view for the reference model
    function int num_compiled_rules();
      return cr_size;
    endfunction

    function string build();
      string message;
      message = this.compile();
      if (message != "") return message;
      message = this.place_index();
      if (message != "") return message;
      message = this.check_positions();
      if (message != "") return message;
      this.build_prefilter();
      this.write_image();
      return "";
    endfunction

    // Check limits, dedup literals and lay out the component records
    function string compile();
      int entry;
      int comp;
      int n;
      int lit;
      int kind;
      int hash;
      int found;
      int span;
      int horizon;
      int form;
      int total;
      int folded;
      int first_byte;

      if (rule_count < 1) return "rules per ruleset: none";
      if (rule_count > MAX_RULES) return $sformatf("rules per ruleset: %0d above %0d", rule_count, MAX_RULES);

      cr_base = cr_id.size();
      cr_size = 0;
      lt_base = lt_kind.size();
      lt_size = 0;
      exact_count = 0;
      approx_count = 0;
      max_span = 0;
      has_counter = 0;
      for (int i = 0; i < 16384; i++) sc_lit_hash_head[i] = -1;
      sc_lit_of_comp.delete();

      // Walk the rules and compile each component
      entry = rule_head;
      while (entry >= 0) begin
        if (re_count[entry] < 1 || re_count[entry] > MAX_COMPONENTS)
          return $sformatf("components per rule: rule %0d has %0d", re_id[entry], re_count[entry]);
        if (re_id[entry] < 0 || re_id[entry] >= MAX_RULES)
          return $sformatf("rule number %0d outside 0 to 4095", re_id[entry]);
        for (int r = 0; r < cr_size; r++)
          if (cr_id[cr_base + r] == re_id[entry]) return $sformatf("rule number %0d used twice", re_id[entry]);
        cr_id.push_back(re_id[entry]);
        cr_first.push_back(cc_lit.size());
        cr_count.push_back(re_count[entry]);
        cr_size++;
        comp = re_head[entry];
        span = 0;
        for (int k = 0; k < re_count[entry]; k++) begin
          n = comp_literal(comp);
          kind = ca_kind[comp] == LIT_APPROX ? KIND_APPROX : (ca_kind[comp] == LIT_NOCASE ? KIND_NOCASE : KIND_CASE);
          if (kind == KIND_APPROX && ca_nocase[comp]) kind = KIND_APPROX + 1;
          if (kind >= KIND_APPROX) begin
            if (n < MIN_APPROX_LEN || n > MAX_APPROX_LEN)
              return $sformatf("approximate literal length: %0d in rule %0d", n, re_id[entry]);
          end else if (n < 1 || n > MAX_EXACT_LEN) begin
            return $sformatf("exact literal length: %0d in rule %0d", n, re_id[entry]);
          end
          if (ca_offset[comp] < 0 || ca_offset[comp] > MAX_ANCHOR || ca_depth[comp] < 0 || ca_depth[comp] > MAX_ANCHOR ||
              ca_within[comp] < 0 || ca_within[comp] > MAX_ANCHOR)
            return $sformatf("anchors: rule %0d component %0d", re_id[entry], k);
          if (k > 0) begin
            if (ca_gap_min[comp] < 0 || ca_gap_max[comp] > MAX_GAP || ca_gap_min[comp] > ca_gap_max[comp])
              return $sformatf("gap maximum: rule %0d component %0d gap %0d to %0d", re_id[entry], k,
                               ca_gap_min[comp], ca_gap_max[comp]);
            if (ca_class_en[comp] && (ca_class_id[comp] < 0 || ca_class_id[comp] > 15))
              return $sformatf("byte class %0d of rule %0d", ca_class_id[comp], re_id[entry]);
          end

          // Fold nocase literals and look the literal up
          if (kind == KIND_NOCASE || kind == KIND_APPROX + 1)
            for (int j = 0; j < n; j++) sc_list[j] = rs_fold_table[index][sc_list[j]];
          hash = kind;
          for (int j = 0; j < n; j++) hash = ((hash * 31) ^ sc_list[j]) & 32'h3FFF_FFFF;
          hash = hash % 16384;
          found = -1;
          lit = sc_lit_hash_head[hash];
          while (lit >= 0 && found < 0) begin
            if (lt_kind[lt_base + lit] == (kind > KIND_APPROX ? KIND_APPROX : kind) &&
                lt_len[lt_base + lit] == n && lt_nocase[lt_base + lit] == (kind == KIND_APPROX + 1 || kind == KIND_NOCASE)) begin
              found = lit;
              for (int j = 0; j < n; j++) if (lt_bytes[lt_off[lt_base + lit] + j] != sc_list[j]) found = -1;
            end
            if (found < 0) lit = sc_lit_hash_next[lit];
          end
          if (found < 0) begin
            found = lt_size;
            if (kind >= KIND_APPROX) begin
              approx_count++;
              if (approx_count > MAX_APPROX) return $sformatf("approximate literals: above %0d", MAX_APPROX);
            end else begin
              exact_count++;
              if (exact_count > MAX_LITERALS) return $sformatf("literals per ruleset: above %0d", MAX_LITERALS);
            end
            lt_kind.push_back(kind > KIND_APPROX ? KIND_APPROX : kind);
            lt_len.push_back(n);
            lt_off.push_back(lt_bytes.size());
            lt_nocase.push_back(kind == KIND_APPROX + 1 || kind == KIND_NOCASE);
            lt_records.push_back(0);
            for (int j = 0; j < n; j++) lt_bytes.push_back(sc_list[j]);
            sc_lit_hash_next[found] = sc_lit_hash_head[hash];
            sc_lit_hash_head[hash] = found;
            lt_size++;
          end

          // Pick the form of the link into this component
          form = FORM_INTERVAL;
          if (k > 0) begin
            horizon = ca_gap_max[comp] + (kind >= KIND_APPROX ? n + 1 : n);
            if (ca_form[comp] == LINK_COUNTER) begin
              form = FORM_COUNTER;
              has_counter = 1;
            end else if (ca_form[comp] == LINK_BITMAP) begin
              if (horizon > MAX_BITMAP_HORIZON)
                return $sformatf("bitmap form: horizon %0d in rule %0d component %0d", horizon, re_id[entry], k);
              form = FORM_BITMAP;
            end else if (ca_form[comp] == LINK_AUTO && horizon <= MAX_BITMAP_HORIZON) begin
              form = FORM_BITMAP;
            end
            span += ca_gap_max[comp];
          end
          span += kind >= KIND_APPROX ? n + 1 : n;
          cc_lit.push_back(found);
          cc_gap_min.push_back(k > 0 ? ca_gap_min[comp] : 0);
          cc_gap_max.push_back(k > 0 ? ca_gap_max[comp] : 0);
          cc_class_en.push_back(k > 0 ? ca_class_en[comp] : 0);
          cc_class_id.push_back(k > 0 ? ca_class_id[comp] : 0);
          cc_form.push_back(form);
          cc_offset.push_back(ca_offset[comp]);
          cc_depth.push_back(ca_depth[comp]);
          cc_within.push_back(ca_within[comp]);
          comp = ca_next[comp];
        end
        if (span > max_span) max_span = span;
        entry = re_next[entry];
      end

      // Count the records of each literal
      for (int r = 0; r < cr_size; r++)
        for (int k = 0; k < cr_count[cr_base + r]; k++) lt_records[lt_base + cc_lit[cr_first[cr_base + r] + k]]++;
      for (int l = 0; l < lt_size; l++) begin
        if (lt_records[lt_base + l] > MAX_RECORDS_PER_LIT)
          return $sformatf("component records per literal: %0d", lt_records[lt_base + l]);
      end

      // Lay out the records: multi-byte literals, one-byte lists by byte value, approximate literals
      sc_rec_comp.delete();
      sc_rec_rule.delete();
      sc_rec_k.delete();
      sc_rec_last.delete();
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        this.pad_record(lt_records[lt_base + l]);
        sc_lit_first_rec[l] = sc_rec_comp.size();
        this.add_records_of(l);
        sc_lit_nrec[l] = sc_rec_comp.size() - sc_lit_first_rec[l];
      end
      for (int b = 0; b < 256; b++) begin
        folded = rs_fold_table[index][b];
        total = 0;
        for (int l = 0; l < lt_size; l++) begin
          kind = lt_kind[lt_base + l];
          first_byte = lt_bytes[lt_off[lt_base + l]];
          if (kind == KIND_APPROX || lt_len[lt_base + l] != 1) continue;
          if ((kind == KIND_CASE && first_byte == b) || (kind == KIND_NOCASE && first_byte == folded))
            total += lt_records[lt_base + l];
        end
        this.pad_record(total);
        sc_byte_rec_first[b] = sc_rec_comp.size();
        for (int l = 0; l < lt_size; l++) begin
          kind = lt_kind[lt_base + l];
          first_byte = lt_bytes[lt_off[lt_base + l]];
          if (kind == KIND_APPROX || lt_len[lt_base + l] != 1) continue;
          if ((kind == KIND_CASE && first_byte == b) || (kind == KIND_NOCASE && first_byte == folded))
            this.add_records_of(l);
        end
        sc_byte_rec_count[b] = sc_rec_comp.size() - sc_byte_rec_first[b];
        if (sc_byte_rec_count[b] > MAX_RECORDS_PER_LIT)
          return $sformatf("component records per literal: byte 0x%02x has %0d", b, sc_byte_rec_count[b]);
      end
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] != KIND_APPROX) continue;
        this.pad_record(lt_records[lt_base + l]);
        sc_lit_first_rec[l] = sc_rec_comp.size();
        this.add_records_of(l);
        sc_lit_nrec[l] = sc_rec_comp.size() - sc_lit_first_rec[l];
      end
      record_count = sc_rec_comp.size();
      rule_words = (record_count + 1) / 2;
      if (rule_words > RULE_STORE_WORDS) return $sformatf("rule store words: %0d above %0d", rule_words, RULE_STORE_WORDS);

      total = this.events_per_position();
      if (total > MAX_EVENTS_PER_POS) return $sformatf("component events per position: %0d can fire at once", total);
      return "";
    endfunction

    // Start a list of an even number of records on a word, which saves a rule store word
    function void pad_record(int count);
      if (count % 2 != 0 || sc_rec_comp.size() % 2 == 0) return;
      sc_rec_comp.push_back(-1);
      sc_rec_rule.push_back(-1);
      sc_rec_k.push_back(0);
      sc_rec_last.push_back(0);
    endfunction

    function void add_records_of(int l);
      for (int r = 0; r < cr_size; r++)
        for (int k = 0; k < cr_count[cr_base + r]; k++)
          if (cc_lit[cr_first[cr_base + r] + k] == l) begin
            sc_rec_comp.push_back(cr_first[cr_base + r] + k);
            sc_rec_rule.push_back(r);
            sc_rec_k.push_back(k);
            sc_rec_last.push_back(k == cr_count[cr_base + r] - 1);
          end
    endfunction

    // Exact literals whose bytes can end together are suffixes of one another
    function bit exact_suffix(int longer, int shorter);
      int a_off;
      int b_off;
      int a_len;
      int b_len;
      int a_byte;
      int b_byte;
      bit both_case;
      a_off = lt_off[lt_base + longer];
      b_off = lt_off[lt_base + shorter];
      a_len = lt_len[lt_base + longer];
      b_len = lt_len[lt_base + shorter];
      if (b_len > a_len) return 0;
      both_case = lt_kind[lt_base + longer] == KIND_CASE && lt_kind[lt_base + shorter] == KIND_CASE;
      for (int j = 1; j <= b_len; j++) begin
        a_byte = lt_bytes[a_off + a_len - j];
        b_byte = lt_bytes[b_off + b_len - j];
        if (!both_case) begin
          a_byte = rs_fold_table[index][a_byte];
          b_byte = rs_fold_table[index][b_byte];
        end
        if (a_byte != b_byte) return 0;
      end
      return 1;
    endfunction

    // Upper bound of the records that fire at one position, taking the
    // longest exact literal (or an approximate one) of any firing set as anchor
    function int events_per_position();
      int all_records;
      int approx_records;
      int worst;
      int sum;
      int a_off;
      int a_len;
      all_records = 0;
      approx_records = 0;
      for (int l = 0; l < lt_size; l++) begin
        all_records += lt_records[lt_base + l];
        if (lt_kind[lt_base + l] == KIND_APPROX) approx_records += lt_records[lt_base + l];
      end
      if (all_records <= MAX_EVENTS_PER_POS) return all_records;
      worst = 0;
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] == KIND_APPROX) continue;
        sum = 0;
        for (int m = 0; m < lt_size; m++)
          if (lt_kind[lt_base + m] != KIND_APPROX && this.exact_suffix(l, m)) sum += lt_records[lt_base + m];
        if (sum + approx_records > MAX_EVENTS_PER_POS) begin
          for (int m = 0; m < lt_size; m++)
            if (lt_kind[lt_base + m] == KIND_APPROX &&
                suffix_distance(lt_off[lt_base + l], lt_len[lt_base + l], lt_off[lt_base + m], lt_len[lt_base + m],
                                index) <= 1)
              sum += lt_records[lt_base + m];
        end
        if (sum > worst) worst = sum;
      end
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] != KIND_APPROX || approx_records <= MAX_EVENTS_PER_POS) continue;
        sum = 0;
        for (int m = 0; m < lt_size; m++)
          if (lt_kind[lt_base + m] == KIND_APPROX &&
              (m == l || suffix_distance(lt_off[lt_base + l], lt_len[lt_base + l], lt_off[lt_base + m],
                                         lt_len[lt_base + m], index) <= 2))
            sum += lt_records[lt_base + m];
        if (sum > worst) worst = sum;
      end
      return worst;
    endfunction

    function bit [31:0] literal_value(int l);
      bit [31:0] value;
      int n;
      int off;
      n = lt_len[lt_base + l];
      off = lt_off[lt_base + l];
      value = 0;
      for (int j = 0; j < 4 && j < n; j++) value[8 * j +: 8] = rs_fold_table[index][lt_bytes[off + n - 1 - j]];
      return value;
    endfunction

    // Place index entries, trying larger tables until every hash fits in two rows
    function string place_index();
      int first_log2;
      int last_log2;
      int rows;
      int entries;
      int ok;
      int row;
      int next_row;
      int slot;
      int granule;
      int off;
      int n;
      bit [63:0] entry;

      entries = 0;
      for (int l = 0; l < lt_size; l++)
        if (lt_kind[lt_base + l] != KIND_APPROX && lt_len[lt_base + l] >= 2) entries++;
      if (index_rows_log2 >= 0) begin
        if (index_rows_log2 > MAX_ROWS_LOG2) return $sformatf("index rows: 2^%0d above 2^11", index_rows_log2);
        first_log2 = index_rows_log2;
        last_log2 = index_rows_log2;
      end else begin
        first_log2 = 0;
        while ((4 << first_log2) < entries && first_log2 < MAX_ROWS_LOG2) first_log2++;
        last_log2 = MAX_ROWS_LOG2;
      end

      ok = 0;
      for (int log2 = first_log2; log2 <= last_log2 && !ok; log2++) begin
        rows = 1 << log2;
        ok = 1;
        for (int r = 0; r < rows; r++) sc_row_fill[r] = 0;
        for (int l = 0; l < lt_size; l++) begin
          if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
          row = index_hash(this.literal_value(l), len_class_of(lt_len[lt_base + l]), key) & (rows - 1);
          sc_row_of[l] = row;
          sc_row_fill[row]++;
        end

        // Only row r spills into row r + 1, so each row takes at most one spill
        for (int r = 0; r < rows; r++) begin
          next_row = (r + 1) % rows;
          if (sc_row_fill[r] > 4) begin
            if (rows == 1 || sc_row_fill[r] > 8) ok = 0;
            else if (sc_row_fill[r] - 4 + (sc_row_fill[next_row] > 4 ? 4 : sc_row_fill[next_row]) > 4) ok = 0;
          end
        end
        if (ok) index_rows_log2 = log2;
      end
      if (!ok) return "index rows read for one length class at one position: a hash needs a third row";

      // Fill own rows first, then the spills, then the literal bytes
      rows = 1 << index_rows_log2;
      for (int r = 0; r < rows; r++) sc_row_fill[r] = 0;
      for (int i = 0; i < rows * 4; i++) sc_index[i] = 0;
      sc_lit_area.delete();
      granule = rows * 4;
      for (int l = 0; l < lt_size; l++) sc_lit_slot[l] = -1;
      for (int pass = 0; pass < 2; pass++) begin
        for (int l = 0; l < lt_size; l++) begin
          if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2 || sc_lit_slot[l] >= 0) continue;
          row = sc_row_of[l];
          if (pass == 0 && sc_row_fill[row] >= 4) continue;
          if (pass == 1) begin
            for (int i = 0; i < 4; i++) sc_index[row * 4 + i][0] = 1'b1;
            row = (row + 1) % rows;
          end
          slot = row * 4 + sc_row_fill[row];
          sc_row_fill[row]++;
          sc_lit_slot[l] = slot;
        end
      end
      for (int l = 0; l < lt_size; l++) begin
        if (sc_lit_slot[l] < 0) continue;
        slot = sc_lit_slot[l];
        n = lt_len[lt_base + l];
        off = lt_off[lt_base + l];
        entry = 0;
        entry[6:1] = n - 1;
        entry[7] = lt_kind[lt_base + l] == KIND_NOCASE;
        for (int j = 0; j < 3 && j < n; j++) entry[8 + 8 * j +: 8] = lt_bytes[off + n - 1 - j];
        if (n >= 4) begin

          // Skip granules so that a literal of up to 32 bytes stays in one word and a
          // longer one spans at most two
          while ((n > SPAN_CHECKED_LEN && 8 * (granule % 4) + n > 64) ||
                 (n <= ONE_WORD_LEN && 8 * (granule % 4) + n > 32)) begin
            for (int j = 0; j < 8; j++) sc_lit_area.push_back(8'h00);
            granule++;
          end
          entry[45:32] = granule;
          sc_lit_granule[l] = granule;
          for (int j = 0; j < 8 * ((n + 7) / 8); j++) sc_lit_area.push_back(j < n ? lt_bytes[off + j] : 8'h00);
          granule += (n + 7) / 8;
        end
        entry[60:46] = sc_lit_first_rec[l];
        entry[63:61] = sc_lit_nrec[l] - 1;
        sc_index[slot] = entry | (sc_index[slot] & 64'h1);
      end
      lit_words = rows + (sc_lit_area.size() + 31) / 32;
      if (lit_words > LIT_STORE_WORDS) return $sformatf("literal store words: %0d above %0d", lit_words, LIT_STORE_WORDS);
      return "";
    endfunction

    // Record words read for a list of records
    function int record_words(int first, int count);
      return count == 0 ? 0 : (first % 2 + count + 1) / 2;
    endfunction

    // Per-position limits of the verifier. Every literal that the walk can pass at a
    // position has the position's folded tail, so the groups of equal folded tails
    // bound what one position reads, and the approximate literals that can end
    // together are bounded as the event count bounds them.
    function string check_positions();
      bit [31:0] value;
      int n;
      int key;
      int chain;
      int table_index;
      int words;
      int lit_words;
      int examined;
      int rule_words;
      int approx_most;
      int approx_words;
      int together;
      int together_words;
      int one_byte;
      int multi_byte;
      int items;
      int folded;

      // Gather the one-byte lists by the folded byte they end on
      for (int v = 0; v < 256; v++) begin
        sc_fold_one[v] = 0;
        sc_fold_one_words[v] = 0;
      end
      one_byte = 0;
      for (int b = 0; b < 256; b++) begin
        if (sc_byte_rec_count[b] == 0) continue;
        one_byte = 1;
        folded = rs_fold_table[index][b];
        words = this.record_words(sc_byte_rec_first[b], sc_byte_rec_count[b]);
        sc_fold_one[folded] = 1;
        if (words > sc_fold_one_words[folded]) sc_fold_one_words[folded] = words;
      end

      // Gather the exact literals by length class and folded tail
      for (int i = 0; i < 65536; i++) begin
        sc_pair_count[i] = 0;
        sc_pair_rule_words[i] = 0;
      end
      for (int i = 0; i < 16384; i++) sc_tail_head[i] = -1;
      sc_tail_key.delete();
      sc_tail_count.delete();
      sc_tail_lit_words.delete();
      sc_tail_rule_words.delete();
      sc_tail_next.delete();
      multi_byte = 0;
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        multi_byte = 1;
        n = lt_len[lt_base + l];
        value = this.literal_value(l);
        words = this.record_words(sc_lit_first_rec[l], sc_lit_nrec[l]);
        if (n == 2) begin
          sc_pair_count[value[15:0]]++;
          sc_pair_rule_words[value[15:0]] += words;
          continue;
        end
        key = int'(value[23:0]);
        table_index = ((key ^ (key >> 10)) * 7) % 16384;
        chain = sc_tail_head[table_index];
        while (chain >= 0 && sc_tail_key[chain] != key) chain = sc_tail_next[chain];
        if (chain < 0) begin
          chain = sc_tail_key.size();
          sc_tail_key.push_back(key);
          sc_tail_count.push_back(0);
          sc_tail_lit_words.push_back(0);
          sc_tail_rule_words.push_back(0);
          sc_tail_next.push_back(sc_tail_head[table_index]);
          sc_tail_head[table_index] = chain;
        end
        sc_tail_count[chain] = sc_tail_count[chain] + 1;
        sc_tail_rule_words[chain] = sc_tail_rule_words[chain] + words;
        if (n >= 4)
          sc_tail_lit_words[chain] = sc_tail_lit_words[chain] + (8 * (sc_lit_granule[l] % 4) + n + 31) / 32;
      end

      // Bound the approximate literals that can end at one offset
      approx_most = 0;
      approx_words = 0;
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] != KIND_APPROX) continue;
        together = 0;
        together_words = 0;
        for (int m = 0; m < lt_size; m++)
          if (lt_kind[lt_base + m] == KIND_APPROX &&
              (m == l || suffix_distance(lt_off[lt_base + l], lt_len[lt_base + l], lt_off[lt_base + m],
                                         lt_len[lt_base + m], index) <= 2)) begin
            together++;
            together_words += this.record_words(sc_lit_first_rec[m], sc_lit_nrec[m]);
          end
        if (together > approx_most) approx_most = together;
        if (together_words > approx_words) approx_words = together_words;
      end

      // Take the worst tail: three bytes, two bytes, or the last byte alone
      lit_words = 0;
      examined = 0;
      rule_words = 0;
      for (int chain_index = 0; chain_index < sc_tail_key.size(); chain_index++) begin
        key = sc_tail_key[chain_index];
        n = sc_tail_count[chain_index] + sc_pair_count[key % 65536] + sc_fold_one[key % 256];
        words = sc_tail_rule_words[chain_index] + sc_pair_rule_words[key % 65536] + sc_fold_one_words[key % 256];
        if (n > examined) examined = n;
        if (words > rule_words) rule_words = words;
        if (sc_tail_lit_words[chain_index] > lit_words) lit_words = sc_tail_lit_words[chain_index];
      end
      for (int pair = 0; pair < 65536; pair++) begin
        n = sc_pair_count[pair] + sc_fold_one[pair % 256];
        words = sc_pair_rule_words[pair] + sc_fold_one_words[pair % 256];
        if (n > examined) examined = n;
        if (words > rule_words) rule_words = words;
      end
      examined += approx_most;
      rule_words += approx_words;
      items = multi_byte + one_byte + approx_most;

      if (examined > MAX_EXAMINED_PER_POS)
        return $sformatf("literals examined at one position: %0d above %0d", examined, MAX_EXAMINED_PER_POS);
      if (items > MAX_ITEMS_PER_POS)
        return $sformatf("verifier items at one position: %0d above %0d", items, MAX_ITEMS_PER_POS);
      if (lit_words > MAX_LIT_WORDS_PER_POS)
        return $sformatf("literal store words at one position: %0d above %0d", lit_words, MAX_LIT_WORDS_PER_POS);
      if (rule_words > MAX_RULE_WORDS_PER_POS)
        return $sformatf("rule store words at one position: %0d above %0d", rule_words, MAX_RULE_WORDS_PER_POS);
      return "";
    endfunction

    // Clear the shift bits of every pair of every literal in its bucket
    function void build_prefilter();
      int bucket;
      int n;
      int off;
      int folded_byte;
      int previous;
      for (int k = 0; k < 16; k++) sc_bucket_len_min[k] = 1000;
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        bucket = this.bucket_of(l);
        if (lt_len[lt_base + l] < sc_bucket_len_min[bucket]) sc_bucket_len_min[bucket] = lt_len[lt_base + l];
      end

      // Set every tested bit, then clear the literals' pairs
      for (int i = 0; i < 256; i++) begin
        sc_prefilter[i] = 0;
        for (int k = 0; k < 16; k++)
          for (int d = 0; d < 8; d++)
            if (d <= sc_bucket_len_min[k] - 2) sc_prefilter[i][8 * k + 7 - d] = 1'b1;
      end
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        bucket = this.bucket_of(l);
        n = lt_len[lt_base + l];
        off = lt_off[lt_base + l];
        for (int d = 0; d < 8 && d <= n - 2; d++) begin
          folded_byte = rs_fold_table[index][lt_bytes[off + n - 1 - d]];
          previous = rs_fold_table[index][lt_bytes[off + n - 2 - d]];
          sc_prefilter[pair_index(previous, folded_byte)][8 * bucket + 7 - d] = 1'b0;
        end
      end
    endfunction

    // Buckets 0 to 3 take two bytes, 4 to 7 three, 8 to 12 four to eight and 13 to 15 the rest
    function int bucket_of(int l);
      int n;
      int last;
      n = lt_len[lt_base + l];
      last = rs_fold_table[index][lt_bytes[lt_off[lt_base + l] + n - 1]];
      if (n == 2) return last % 4;
      if (n == 3) return 4 + last % 4;
      if (n <= 8) return 8 + n - 4;
      return 13 + last % 3;
    endfunction

    function void put_beat(bit [255:0] beat);
      ppk_bytes data;
      data = image;
      for (int i = 0; i < 32; i++) data.push(beat[8 * i +: 8]);
    endfunction

    function void write_image();
      ppk_bytes data;
      bit [255:0] beat;
      bit [127:0] rec;
      int comp;
      int next_comp;
      int rule;
      int k;
      int lit;
      int beats;

      beats = 1 + 64 + 128 + 2 * approx_count + lit_words + rule_words;
      data = new();
      data.reserve(32 * beats);
      image = data;

      // Write the header
      beat = 0;
      beat[31:0] = 32'h494B_5050;
      beat[63:32] = 1;
      beat[95:64] = key;
      beat[111:96] = exact_count;
      beat[127:112] = cr_size;
      beat[143:128] = approx_count;
      beat[159:144] = index_rows_log2;
      beat[175:160] = lit_words;
      beat[191:176] = rule_words;
      this.put_beat(beat);

      // Write the decoder table
      for (int b = 0; b < 256; b += 4) begin
        beat = 0;
        for (int j = 0; j < 4; j++) begin
          beat[64 * j +: 16] = rs_class_table[index][b + j];
          beat[64 * j + 16 +: 8] = rs_fold_table[index][b + j];
          if (sc_byte_rec_count[b + j] > 0) begin
            beat[64 * j + 24] = 1'b1;
            beat[64 * j + 32 +: 16] = sc_byte_rec_first[b + j];
            beat[64 * j + 48 +: 4] = sc_byte_rec_count[b + j];
          end
        end
        this.put_beat(beat);
      end

      // Write the prefilter table
      for (int i = 0; i < 256; i += 2) begin
        beat = {sc_prefilter[i + 1], sc_prefilter[i]};
        this.put_beat(beat);
      end

      // Write the approximate literals
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] != KIND_APPROX) continue;
        beat = 0;
        for (int j = 0; j < lt_len[lt_base + l]; j++) beat[8 * j +: 8] = lt_bytes[lt_off[lt_base + l] + j];
        this.put_beat(beat);
        beat = 0;
        beat[5:0] = lt_len[lt_base + l] - 1;
        beat[6] = lt_nocase[lt_base + l];
        beat[31:16] = sc_lit_first_rec[l];
        beat[35:32] = sc_lit_nrec[l];
        this.put_beat(beat);
      end

      // Write the literal store words
      for (int r = 0; r < (1 << index_rows_log2); r++) begin
        beat = {sc_index[4 * r + 3], sc_index[4 * r + 2], sc_index[4 * r + 1], sc_index[4 * r]};
        this.put_beat(beat);
      end
      for (int w = 0; w < (sc_lit_area.size() + 31) / 32; w++) begin
        beat = 0;
        for (int i = 0; i < 32; i++)
          if (32 * w + i < sc_lit_area.size()) beat[8 * i +: 8] = sc_lit_area[32 * w + i];
        this.put_beat(beat);
      end

      // Write the rule store words
      for (int w = 0; w < rule_words; w++) begin
        beat = 0;
        for (int half = 0; half < 2; half++) begin
          int i;
          i = 2 * w + half;
          if (i >= record_count || sc_rec_comp[i] < 0) continue;
          comp = sc_rec_comp[i];
          rule = sc_rec_rule[i];
          k = sc_rec_k[i];
          rec = 0;
          rec[11:0] = cr_id[cr_base + rule];
          rec[15:12] = k;
          rec[16] = sc_rec_last[i];
          if (k > 0) begin
            rec[20:19] = cc_form[comp];
            rec[32:21] = cc_gap_min[comp];
            rec[44:33] = cc_gap_max[comp];
            rec[48:45] = cc_class_id[comp];
            rec[49] = cc_class_en[comp];
          end
          if (!sc_rec_last[i]) begin
            next_comp = comp + 1;
            lit = cc_lit[next_comp];
            rec[51:50] = cc_form[next_comp];
            rec[64:52] = cc_gap_max[next_comp] + lt_len[lt_base + lit] + (lt_kind[lt_base + lit] == KIND_APPROX ? 1 : 0);
            rec[116:113] = cc_class_id[next_comp];
            rec[117] = cc_class_en[next_comp];
            rec[127:118] = (cc_gap_max[next_comp] - cc_gap_min[next_comp] > 1023) ? 1023 :
                           cc_gap_max[next_comp] - cc_gap_min[next_comp];
          end
          rec[80:65] = cc_offset[comp];
          rec[96:81] = cc_depth[comp];
          rec[112:97] = cc_within[comp];
          beat[128 * half +: 128] = rec;
        end
        this.put_beat(beat);
      end
    endfunction
  endclass

endpackage
