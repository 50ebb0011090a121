// Reference model self-test

module tb;
  import ppk_rule_pkg::*;
  import ppk_ref_pkg::*;

  ppk_scoreboard sb ();

  byte unsigned letter_code[4] = '{8'h61, 8'h62, 8'h63, 8'h41};
  int passed = 0;
  int failed = 0;

  ppk_ruleset rs;
  ppk_rule rule;
  ppk_component comp;
  ppk_ref_flow flow;
  ppk_ref_job_result result;
  ppk_bytes payload;

  task automatic check(bit ok, string name, string detail = "");
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s %s", name, detail);
    end
  endtask

  function automatic string match_list(ppk_ref_job_result r);
    string text;
    ppk_ref_match_t m;
    text = "";
    for (int i = 0; i < r.num_matches(); i++) begin
      m = r.get_match(i);
      text = {text, $sformatf("%0d@%0d ", m.rule, m.end_offset)};
    end
    return text;
  endfunction

  function automatic ppk_component literal(ppk_lit_kind_e kind, string text, int gap_min = 0, int gap_max = 0);
    ppk_component c;
    c = new(kind, text, gap_min, gap_max);
    return c;
  endfunction

  function automatic bit expects(ppk_ref_job_result r, int flag);
    bit [15:0] flags;
    flags = r.expected_flags;
    return flags[flag];
  endfunction

  function automatic bit ignores(ppk_ref_job_result r, int flag);
    bit [15:0] flags;
    flags = r.dont_care_flags;
    return flags[flag];
  endfunction

  function automatic ppk_bytes bytes_of(string text);
    ppk_bytes b;
    b = new();
    b.push_string(text);
    return b;
  endfunction

  // Run one job on a new flow and compare the match list
  task automatic scan(string name, ppk_ruleset set, string text, string expected, int unsigned offset = 0);
    ppk_ref_flow f;
    ppk_ref_job_result r;
    string got;
    f = new();
    r = ppk_ref_run_job(set, f, offset, bytes_of(text), 1, 0, 0, 1, 32'hFFFF_FFFF, 0);
    got = match_list(r);
    check(got == expected, name, $sformatf("got '%s' expected '%s'", got, expected));
  endtask

  function automatic ppk_ruleset two_part(int id, ppk_lit_kind_e first_kind, string first, ppk_lit_kind_e second_kind,
                                          string second, int gap_min, int gap_max, ppk_link_form_e form = LINK_AUTO);
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    string message;
    set = new();
    r = new(id);
    c = new(first_kind, first);
    r.add(c);
    c = new(second_kind, second, gap_min, gap_max);
    c.form = form;
    r.add(c);
    set.add(r);
    message = set.build();
    if (message != "") $display("build refused: %s", message);
    return set;
  endfunction

  function automatic string repeat_byte(string letter, int count);
    string text;
    text = "";
    for (int i = 0; i < count; i++) text = {text, letter};
    return text;
  endfunction

  function automatic string pick_letter(int i);
    if (i == 0) return "a";
    if (i == 1) return "b";
    if (i == 2) return "c";
    return "A";
  endfunction

  // Signature r ends in its own number, so the last four bytes differ, and takes 8 bytes
  // or more so that it is in the long class
  function automatic string signature(int r);
    string text;
    text = "sigmas";
    for (int i = 0; i < r % 9; i++) text = {text, "k"};
    text = {text, "_", $sformatf("%0d", r)};
    return text;
  endfunction

  // Expect build() to refuse and name the limit
  task automatic refuse(string name, ppk_ruleset set, string limit);
    string message;
    message = set.build();
    check(message.len() >= limit.len() && message.substr(0, limit.len() - 1) == limit, name,
          $sformatf("build returned '%s'", message));
    $display("  %s: %s", name, message);
  endtask

  // Literal of raw bytes
  function automatic ppk_component bytes_literal(ppk_bytes data, int gap_max = 0);
    ppk_component c;
    c = new(LIT_EXACT, "", 0, gap_max);
    c.bytes = data;
    return c;
  endfunction

  // Literal i of 6 or 8 bytes whose rows spread evenly: its last two bytes carry i, and
  // the row hash maps them one to one onto the low 10 or 11 row bits
  function automatic ppk_bytes balanced_bytes(int length, int i, int prefix);
    ppk_bytes data;
    data = new();
    for (int j = 0; j < length - 4; j++) data.push(8'(prefix + j));
    data.push(8'h4B);
    data.push(8'h6B);
    data.push(8'(i >> 8));
    data.push(8'(i));
    return data;
  endfunction

  // Ruleset of pairs of literals, rule r holding literals 2r and 2r + 1, with case
  // folding off so that any byte value stays distinct. The first literal can be longer.
  function automatic ppk_ruleset mixed_set(int long_count, int mid_count, int short_count, bit [31:0] key,
                                           int first_length = 8);
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    ppk_bytes data;
    int total;
    set = new(key);
    for (int b = 0; b < 256; b++) set.set_fold(b, b);
    total = long_count + mid_count + short_count;
    r = null;
    for (int i = 0; i < total; i++) begin
      if (i % 2 == 0) r = new(i / 2);
      if (i < long_count) c = bytes_literal(balanced_bytes(i == 0 ? first_length : 8, i, 8'h70), i % 2 ? 16 : 0);
      else if (i < long_count + mid_count) c = bytes_literal(balanced_bytes(6, i - long_count, 8'h60), i % 2 ? 16 : 0);
      else begin
        data = new();
        data.push(8'h21);
        data.push(8'(i));
        c = bytes_literal(data, i % 2 ? 16 : 0);
      end
      r.add(c);
      if (i % 2 == 1 || i == total - 1) set.add(r);
    end
    return set;
  endfunction

  function automatic void add_text(ppk_ruleset set, int id, string text, ppk_lit_kind_e kind = LIT_EXACT,
                                   int records = 1);
    ppk_rule r;
    ppk_component c;
    for (int k = 0; k < records; k++) begin
      r = new(id + k);
      c = new(kind, text);
      r.add(c);
      set.add(r);
    end
  endfunction

  // Path n of 9 to 40 bytes ending in .php, distinct from every other path in its last eight bytes
  function automatic string php_path(int n);
    string path;
    int length;
    path = "/wp-content/plugins/upload/shell/admin/cache/tmp/";
    length = 9 + n % 32;
    return {path.substr(path.len() - (length - 8), path.len() - 1), $sformatf("-%03d.php", n)};
  endfunction

  function automatic ppk_ruleset php_set(bit with_paths, bit with_names, bit with_uris);
    ppk_ruleset set;
    string names[8];
    string uris[3];
    names = '{".php", "x.php", "up.php", "sh.php", "c99.php", "r57.php", "wso.php", "cmd.php"};
    uris = '{"/admin/index.php", "/wp-admin/index.php", "/phpmyadmin/index.php"};
    set = new();
    if (with_paths) for (int n = 0; n < 256; n++) add_text(set, n, php_path(n));
    if (with_names) for (int i = 0; i < 8; i++) add_text(set, 300 + i, names[i]);
    if (with_uris) for (int i = 0; i < 3; i++) add_text(set, 320 + i, uris[i]);
    return set;
  endfunction

  // Expect build() to accept, its placement check included
  task automatic accept(string name, ppk_ruleset set);
    string message;
    message = set.build();
    check(message == "", name, message);
    $display("  %s: %0d literal words in %0d lines, %0d rule words in %0d lines, key %h, worst %0d examined, %0d words",
             name, set.lit_words(), set.lit_lines(), set.rule_words(), set.rule_lines(), set.key_used(),
             set.examined_most, set.lit_words_most);
  endtask

  bit [23:0] term_one[256];
  bit [23:0] term_six[256];
  int spread_pick[4096];

  // Compare the builder's byte mix, fingerprint, class-3 value and row hash with the
  // design package's on random inputs
  task automatic package_cross_check();
    bit [31:0] key_value;
    bit [7:0] value;
    bit [23:0] terms;
    bit [31:0] low;
    bit [31:0] upper;
    int back;
    int count;
    int errors;
    errors = 0;
    for (int i = 0; i < 4000; i++) begin
      key_value = $urandom;
      value = $urandom;
      back = $urandom_range(7);
      if (mix_byte(value, back, key_value) != ppk_pkg::index_byte_mix(value, 3'(back), key_value)) errors++;
      if (fp_term(value, back) != ppk_pkg::index_fp_term(value, 3'(back))) errors++;
      terms = $urandom;
      count = 4 + $urandom_range(4);
      if (fp_finish(terms, count, key_value) != ppk_pkg::index_fp_finish(terms, 4'(count), key_value)) errors++;
      low = $urandom;
      upper = $urandom;
      if (long_value(low, upper) != ppk_pkg::index_long_value(low, upper)) errors++;
      if (index_hash(low, back % 4, key_value) != ppk_pkg::index_hash(low, 2'(back % 4), key_value)) errors++;
    end
    check(errors == 0, "byte mix, fingerprint, class-3 value and row hash match the package",
          $sformatf("%0d differ", errors));
  endtask

  // No two 8-byte strings that differ in one to three bytes share a fingerprint
  task automatic fingerprint_check();
    bit [31:0] key_value;
    bit [63:0] base;
    bit [63:0] other;
    bit [23:0] rest;
    bit [23:0] reference;
    int collisions;
    int position[3];
    key_value = 32'h3C5A_9E01;
    base = {$urandom, $urandom};
    rest = 0;
    for (int j = 0; j < 8; j++) if (j != 1 && j != 6) rest ^= fp_term(mix_byte(base[8 * j +: 8], j, key_value), j);
    for (int v = 0; v < 256; v++) begin
      term_one[v] = fp_term(mix_byte(v, 1, key_value), 1);
      term_six[v] = fp_term(mix_byte(v, 6, key_value), 6);
    end
    reference = fingerprint(base, 8, key_value);
    check(fp_finish(rest ^ term_one[base[15:8]] ^ term_six[base[55:48]], 8, key_value) == reference,
          "fingerprint is the finish of its terms");
    collisions = 0;
    for (int d1 = 1; d1 < 256; d1++)
      for (int d6 = 1; d6 < 256; d6++)
        if (fp_finish(rest ^ term_one[base[15:8] ^ d1] ^ term_six[base[55:48] ^ d6], 8, key_value) == reference)
          collisions++;
    check(collisions == 0, "no fingerprint collision for two differing bytes, all 65,025 pairs at bytes 1 and 6",
          $sformatf("%0d collisions", collisions));
    collisions = 0;
    for (int i = 0; i < 3000; i++) begin
      base = {$urandom, $urandom};
      position[0] = $urandom_range(7);
      position[1] = (position[0] + 1 + $urandom_range(6)) % 8;
      position[2] = position[0];
      while (position[2] == position[0] || position[2] == position[1]) position[2] = $urandom_range(7);
      other = base;
      for (int k = 0; k < 3; k++) other[8 * position[k] +: 8] = base[8 * position[k] +: 8] ^ (1 + $urandom_range(254));
      if (fingerprint(other, 8, key_value) == fingerprint(base, 8, key_value)) collisions++;
    end
    check(collisions == 0, "no fingerprint collision for three differing bytes, 3,000 samples",
          $sformatf("%0d collisions", collisions));
  endtask

  // The builder's tie classes against rows under many keys: class 2 rows move by a key
  // constant, and class-3 rows are swept over every value of each key byte
  task automatic tie_check();
    bit [63:0] a;
    bit [63:0] b;
    bit [31:0] key_value;
    int len_class;
    int rows_log2;
    int bad;
    int tied_count[2];
    int untied_count[2];
    bit tied;
    bit same;
    bad = 0;
    for (int c = 0; c < 2; c++) begin
      tied_count[c] = 0;
      untied_count[c] = 0;
    end
    for (int trial = 0; trial < 240; trial++) begin
      len_class = 2 + trial % 2;
      rows_log2 = 1 + $urandom_range(trial < 160 ? 3 : 10);
      a = {$urandom, $urandom};
      b = a;
      for (int k = 0; k < 1 + $urandom_range(1); k++)
        if (len_class == 2) b[8 * $urandom_range(3) +: 8] = $urandom;
        else b[8 * (trial % 4 == 1 ? 4 + $urandom_range(3) : $urandom_range(7)) +: 8] = $urandom;
      tied = tie_id(len_class, a, rows_log2) == tie_id(len_class, b, rows_log2);
      same = 1;
      if (len_class == 2) begin
        for (int k = 0; k < 8; k++) begin
          key_value = $urandom;
          if (class_row(2, a, key_value, rows_log2) != class_row(2, b, key_value, rows_log2)) same = 0;
        end
      end else begin
        for (int j = 0; j < 4 && same; j++) begin
          key_value = $urandom;
          for (int k = 0; k < 256 && same; k++) begin
            key_value[8 * j +: 8] = k;
            if (class_row(3, a, key_value, rows_log2) != class_row(3, b, key_value, rows_log2)) same = 0;
          end
        end
      end
      if (tied != same) bad++;
      if (tied) tied_count[len_class - 2]++;
      else untied_count[len_class - 2]++;
    end
    check(bad == 0 && tied_count[0] > 0 && tied_count[1] > 0 && untied_count[0] > 0 && untied_count[1] > 0,
          "tie classes agree with rows over keys",
          $sformatf("%0d disagree, class 2 %0d tied %0d not, class 3 %0d tied %0d not", bad, tied_count[0],
                    untied_count[0], tied_count[1], untied_count[1]));
  endtask

  // Byte j of padding literal i: AAAAAAAA, 0x90, 0x00, spaces, slashes, dots, dashes,
  // equals signs, CRLF and 0xFF
  function automatic bit [7:0] padding_byte(int i, int j);
    case (i)
      0: return 8'h41;
      1: return 8'h90;
      2: return 8'h00;
      3: return 8'h20;
      4: return 8'h2F;
      5: return 8'h2E;
      6: return 8'h2D;
      7: return 8'h3D;
      8: return j % 2 ? 8'h0A : 8'h0D;
      default: return 8'hFF;
    endcase
  endfunction

  function automatic bit [63:0] padding_last8(ppk_ruleset set, int i);
    bit [63:0] value;
    for (int k = 0; k < 8; k++) value[8 * k +: 8] = set.fold(padding_byte(i, 7 - k));
    return value;
  endfunction

  function automatic ppk_bytes spread_bytes(int n);
    ppk_bytes data;
    data = new();
    data.push_string("Lit~~");
    data.push(8'h80 | 8'(((n >> 12) % 2) << 3));
    data.push(8'h80 | 8'((n >> 7) % 32));
    data.push(8'h80 | 8'(n % 128));
    return data;
  endfunction

  function automatic bit [63:0] last8_of(ppk_ruleset set, ppk_bytes data);
    bit [63:0] value;
    value = 0;
    for (int j = 0; j < 8 && j < data.size(); j++) value[8 * j +: 8] = set.fold(data.get(data.size() - 1 - j));
    return value;
  endfunction

  // Four thousand rules of four components over 4,096 literals, with the first
  // components of the last two rules a one-byte and an approximate literal if asked
  function automatic ppk_ruleset four_component_set(bit odd_kinds);
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    int fill[1024];
    int count;
    int offset;
    set = new(32'hD213_1000);
    for (int i = 0; i < 1024; i++) fill[i] = 0;
    count = 0;
    for (int n = 0; n < 8192 && count < 4096; n++) begin
      offset = int'(tie_id(3, last8_of(set, spread_bytes(n)), 10)) & 1023;
      if (fill[offset] < 4) begin
        fill[offset]++;
        spread_pick[count] = n;
        count++;
      end
    end
    for (int rule_id = 0; rule_id < 4096; rule_id++) begin
      r = new(rule_id);
      for (int k = 0; k < 4; k++) begin
        if (odd_kinds && k == 0 && rule_id == 4094) c = new(LIT_EXACT, "x");
        else if (odd_kinds && k == 0 && rule_id == 4095) c = new(LIT_APPROX, "needle");
        else c = bytes_literal(spread_bytes(spread_pick[(rule_id + k) % 4096]), k == 0 ? 0 : 16);
        r.add(c);
      end
      set.add(r);
    end
    return set;
  endfunction

  // Record columns of the first index entry of a class with this length
  function automatic bit [63:0] entry_columns(ppk_ruleset set, int len_class, int length);
    bit [63:0] entry;
    bit [63:0] columns;
    columns = '1;
    for (int r = 0; r < (1 << set.class_rows_log2(len_class)); r++)
      for (int i = 0; i < 4; i++) begin
        entry = set.index_entry(len_class, r, i);
        if (entry[6:1] == length - 1) columns = record_columns(entry[60:46], entry[63:61] + 1);
      end
    return columns;
  endfunction

  // Write an index entry back into a built image
  function automatic void put_entry(ppk_ruleset set, int len_class, int row, int slot, bit [63:0] entry);
    ppk_bytes data;
    int first;
    data = set.image;
    first = 32 * (set.lit_beat() + set.row_word(len_class, row)) + 8 * slot;
    for (int i = 0; i < 8; i++) data.set(first + i, entry[8 * i +: 8]);
  endfunction

  // Break a built image in three ways and expect the placement check to name each
  task automatic placement_faults();
    ppk_ruleset set;
    bit [63:0] entry;
    bit [63:0] first_entry;
    bit [255:0] beat;
    ppk_bytes data;
    string message;
    int found;
    int first_row;
    int first_slot;

    // Give c99.php the records of .php
    set = new();
    add_text(set, 0, ".php", LIT_EXACT, 4);
    add_text(set, 10, "c99.php", LIT_EXACT, 4);
    message = set.build();
    found = 0;
    for (int r = 0; r < (1 << set.class_rows_log2(2)); r++)
      for (int i = 0; i < 4; i++) begin
        entry = set.index_entry(2, r, i);
        if (entry[6:1] == 3) first_entry = entry;
      end
    for (int r = 0; r < (1 << set.class_rows_log2(2)); r++)
      for (int i = 0; i < 4; i++) begin
        entry = set.index_entry(2, r, i);
        if (entry[6:1] == 6) begin
          entry[60:46] = first_entry[60:46];
          put_entry(set, 2, r, i, entry);
          found++;
        end
      end
    message = set.check_placement();
    check(found == 1 && message.len() > 19 && message.substr(0, 18) == "placement check 3: ",
          "placement check finds records that share a bank", message);

    // Move a class-2 literal of a read set one line down in its own column
    set = mixed_set(1100, 948, 0, 32'h0B0B_0002);
    message = set.build();
    found = 0;
    for (int r = 0; r < (1 << set.class_rows_log2(2)) && found == 0; r++) begin
      first_entry = set.index_entry(2, r, 0);
      entry = set.index_entry(2, r, 1);
      if (first_entry[6:1] != 0 && entry[6:1] != 0 && first_entry[45:32] / 4 != entry[45:32] / 4) begin
        entry[45:32] = first_entry[45:32] + 4 * 64;
        put_entry(set, 2, r, 1, entry);
        found = 1;
      end
    end
    message = set.check_placement();
    check(found == 1 && message.len() > 19 && message.substr(0, 18) == "placement check 1: ",
          "placement check finds a read set on two words of one bank", message);

    // Put the class-2 share on the class-3 share
    beat = set.image_beat(0);
    data = set.image;
    data.set(32 * 0 + (199 + 16 * 2) / 8, 8'(beat[(199 + 16 * 2) / 8 * 8 +: 8] & ~(8'h3F << ((199 + 16 * 2) % 8))));
    data.set(32 * 0 + (199 + 16 * 2) / 8 + 1, 8'(beat[((199 + 16 * 2) / 8 + 1) * 8 +: 8] & 8'hE0));
    message = set.check_placement();
    check(message.len() > 19 && message.substr(0, 18) == "placement check 4: ",
          "placement check finds overlapping shares", message);

    // Expect build() to fail when its image puts both shares on column 0
    set = new();
    add_text(set, 0, ".php");
    add_text(set, 1, "index.php");
    message = set.build();
    check(message == "" && set.class_present(2) && set.class_present(3), "build of .php and index.php", message);

    // Point index.php at the bytes of .php
    first_entry = set.index_entry(2, set.class_row_of(2, last8_of(set, bytes_of(".php"))), 0);
    first_row = set.class_row_of(3, last8_of(set, bytes_of("index.php")));
    entry = set.index_entry(3, first_row, 0);
    found = first_entry[6:1] == 3 && entry[6:1] == 8;
    entry[45:32] = first_entry[45:32];
    put_entry(set, 3, first_row, 0, entry);
    message = set.check_placement();
    check(found == 1 && message.len() > 19 && message.substr(0, 18) == "placement check 4: ",
          "placement check finds class-2 and class-3 words on one column", message);
    set.fault_share_column = 0;
    message = set.build();
    check(message.len() > 19 && message.substr(0, 18) == "placement check 4: ",
          "build fails on its placement check", message);
    $display("  build of a broken image: %s", message);
  endtask

  // Placement check failures, as against refusals of the ruleset
  function automatic bit is_violation(string message);
    for (int i = 0; i + 7 <= message.len(); i++)
      if (message.substr(i, i + 6) == "neither") return 1;
    if (message.len() >= 12 && message.substr(0, 11) == "image header") return 1;
    return message.len() >= 15 && message.substr(0, 14) == "placement check";
  endfunction

  // Build random small rulesets and check every accepted image's placement
  task automatic random_placements();
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    string text;
    string message;
    int accepted;
    int violations;
    int rules;
    int parts;
    int length;
    int seed;
    string first_violation;
    accepted = 0;
    violations = 0;
    first_violation = "";
    seed = 91;
    void'($urandom(seed));
    for (int trial = 0; trial < 60; trial++) begin
      set = new($urandom);
      rules = 10 + $urandom_range(50);
      for (int id = 0; id < rules; id++) begin
        r = new(id);
        parts = 1 + $urandom_range(2);
        for (int k = 0; k < parts; k++) begin
          text = "";
          length = $urandom_range(9) == 0 ? 1 : 2 + $urandom_range(12);
          for (int j = 0; j < length; j++) text = $sformatf("%s%c", text, 8'h61 + $urandom_range(trial % 3 == 0 ? 3 : 12));
          if (k > 0 && $urandom_range(15) == 0 && length >= 4) c = new(LIT_APPROX, text, 0, 8);
          else if ($urandom_range(3) == 0) c = new(LIT_NOCASE, text, 0, k == 0 ? 0 : 8);
          else c = new(LIT_EXACT, text, 0, k == 0 ? 0 : 8);
          r.add(c);
        end
        set.add(r);
      end
      message = set.build();
      if (is_violation(message)) begin
        violations++;
        if (first_violation == "") first_violation = message;
      end else if (message == "") begin
        accepted++;
      end
    end
    check(accepted >= 10 && violations == 0, "random rulesets pass the placement check",
          $sformatf("%0d accepted, %0d violations, first '%s'", accepted, violations, first_violation));
    $display("  random rulesets: %0d of 60 accepted", accepted);
  endtask

  task automatic index_acceptance();
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    ppk_bytes data;
    string text;
    bit [63:0] entry;
    bit [63:0] columns;
    bit [255:0] beat;
    bit ok;

    // Take 256 paths ending in .php, 9 to 40 bytes, with distinct last eight bytes
    set = php_set(1, 0, 0);
    accept("256 paths ending in .php", set);
    ok = 1;
    for (int n = 0; n < 256; n++) begin
      text = php_path(n);
      if (text.len() != 9 + n % 32) ok = 0;
    end
    check(ok, "paths of 9 to 40 bytes");

    // Take the three URIs, one fingerprint over 8 granules in 2 words
    set = php_set(0, 0, 1);
    accept("three URI literals", set);
    check(set.lit_words_most == 2 && set.examined_most == 3, "three URI literals pass 3 and read 2 words",
          $sformatf("%0d words, %0d examined", set.lit_words_most, set.examined_most));

    // Take eight tied .php names, four lengths in 2 words
    set = php_set(0, 1, 0);
    accept("eight tied .php names", set);
    check(set.examined_most == 4 && set.lit_words_most == 2, "eight .php names pass 4 and read 2 words",
          $sformatf("%0d examined, %0d words", set.examined_most, set.lit_words_most));

    // Take the paths with the names and the paths with the URIs, as the two slots of php_ruleset
    set = php_set(1, 1, 0);
    accept("256 paths and the eight names", set);
    set = php_set(1, 0, 1);
    accept("256 paths and the three URIs", set);

    // Take the ten padding literals, pairwise untied at 2^2 to 2^11 rows
    set = new();
    for (int i = 0; i < 10; i++) begin
      data = new();
      for (int j = 0; j < 8; j++) data.push(padding_byte(i, j));
      r = new(i);
      r.add(bytes_literal(data));
      set.add(r);
    end
    accept("ten padding literals", set);
    ok = 1;
    for (int n = 2; n <= 11; n++)
      for (int i = 0; i < 10; i++)
        for (int j = i + 1; j < 10; j++)
          if (tie_id(3, padding_last8(set, i), n) == tie_id(3, padding_last8(set, j), n)) ok = 0;
    check(ok, "padding literals pairwise untied at 2^2 to 2^11 rows");

    // Take the perf_scan mix at 8,192 literals
    set = new(32'hD213_0001);
    for (int i = 0; i < 4096; i++) begin
      r = new(i);
      r.add(bytes_literal(spread_bytes(2 * i)));
      r.add(bytes_literal(spread_bytes(2 * i + 1), 400));
      set.add(r);
    end
    accept("perf_scan mix at 8,192 literals", set);
    check(set.lit_words() == 4096 && set.lit_lines() == 64 && set.class_columns_log2(3) == 5,
          "perf_scan mix in 64 lines, class 3 in 32 columns");

    set = mixed_set(4096, 4096, 0, 32'h0B0B_0001);
    accept("4,096 + 4,096 literals of 8 and 6 bytes", set);
    check(set.lit_lines() == 64 && set.lit_words() == 4096, "4,096 + 4,096 in 64 lines",
          $sformatf("%0d lines", set.lit_lines()));
    set = mixed_set(1100, 948, 0, 32'h0B0B_0002);
    accept("1,100 + 948 literals of 8 and 6 bytes", set);
    check(set.lit_lines() == 32 && set.lit_words() == 2048, "1,100 + 948 in 32 lines",
          $sformatf("%0d lines", set.lit_lines()));
    set = mixed_set(4095, 4096, 0, 32'h0B0B_0003);
    accept("4,095 + 4,096 literals of 8 and 6 bytes", set);
    check(set.lit_lines() == 64, "4,095 + 4,096 in 64 lines", $sformatf("%0d lines", set.lit_lines()));

    // Take 4,096 rules of four components, then with a one-byte and an approximate literal
    set = four_component_set(0);
    accept("4,096 rules of four components", set);
    check(set.rule_lines() <= 129, "4,096 rules of four components in 129 lines or fewer",
          $sformatf("%0d lines", set.rule_lines()));
    set = four_component_set(1);
    accept("4,096 rules of four components with a one-byte and an approximate literal", set);

    // Take eight tied .php names next to four /php names on the adjacent row
    set = new();
    add_text(set, 0, ".php");
    add_text(set, 1, "x.php");
    add_text(set, 2, "up.php");
    add_text(set, 3, "sh.php");
    add_text(set, 4, "c99.php");
    add_text(set, 5, "r57.php");
    add_text(set, 6, "wso.php");
    add_text(set, 7, "cmd.php");
    add_text(set, 8, "/php");
    add_text(set, 9, "a/php");
    add_text(set, 10, "ab/php");
    add_text(set, 11, "abc/php");
    accept("8 .php and 4 /php names on adjacent rows", set);

    // Keep an approximate literal's records off every one-byte literal's columns
    set = new();
    add_text(set, 0, "abcd", LIT_APPROX, 3);
    add_text(set, 10, "x", LIT_EXACT, 3);
    accept("approximate abcd and one-byte x", set);
    beat = set.image_beat(set.approx_beat() + 1);
    columns = record_columns(beat[31:16], beat[35:32]);
    entry = set.decoder_entry("x");
    check((columns & record_columns(entry[47:32], entry[51:48])) == 0, "abcd and x in disjoint record columns");

    set = new();
    add_text(set, 0, ".php", LIT_EXACT, 4);
    add_text(set, 10, "c99.php", LIT_EXACT, 4);
    accept(".php and c99.php", set);
    check((entry_columns(set, 2, 4) & entry_columns(set, 2, 7)) == 0, ".php and c99.php in disjoint record columns");
  endtask

  task automatic index_refusal();
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    string text;
    string message;
    int count[2];
    int position;
    bit [63:0] last8;

    // Take six literals that share their last eight bytes and refuse seven
    set = new();
    for (int i = 0; i < 6; i++) add_text(set, i, $sformatf("%c12345678", 8'h61 + i));
    accept("six literals examined", set);
    check(set.examined_most == 6, "six literals examined at one position", $sformatf("%0d", set.examined_most));
    set = new();
    for (int i = 0; i < 7; i++) add_text(set, i, $sformatf("%c12345678", 8'h61 + i));
    refuse("seven literals examined", set, "literals examined at one position: 7 above 6");

    // Refuse the whole .php ruleset: 4 names and 3 URIs can be examined at ndex.php
    set = php_set(1, 1, 1);
    refuse("paths, names and URIs together", set, "literals examined at one position: 7 above 6");

    // Refuse four verifier items: a candidate, a one-byte literal and two close approximate ones
    set = new();
    add_text(set, 0, "xyz");
    add_text(set, 1, "q");
    add_text(set, 2, "abcdef", LIT_APPROX);
    add_text(set, 3, "abcdxf", LIT_APPROX);
    refuse("four verifier items", set, "verifier items at one position: 4 above 3");

    // Refuse five literal store words: 6 + 6 + 5 granules with one fingerprint
    set = new();
    add_text(set, 0, {repeat_byte("a", 40), "12345678"});
    add_text(set, 1, {repeat_byte("b", 40), "12345678"});
    add_text(set, 2, {repeat_byte("c", 32), "12345678"});
    refuse("five literal store words", set, "literal store words read at one position: 5 above 4");
    set = new();
    add_text(set, 0, {repeat_byte("a", 40), "12345678"});
    add_text(set, 1, {repeat_byte("b", 40), "12345678"});
    add_text(set, 2, {repeat_byte("c", 24), "12345678"});
    accept("four literal store words", set);

    // Refuse seven rule store words: 8 records on ab and 6 on its extension xab
    set = new();
    add_text(set, 0, "ab", LIT_EXACT, 8);
    add_text(set, 8, "xab", LIT_EXACT, 6);
    refuse("seven rule store words", set, "rule store words read at one position: 7 above 6");

    // Refuse a hash that needs a third row: 5 + 5 literals on two adjacent rows of four
    set = new();
    count[0] = 0;
    count[1] = 0;
    for (int i = 0; i < 4096 && count[0] + count[1] < 10; i++) begin
      text = $sformatf("q%c%c%c", 8'h61 + i % 26, 8'h61 + (i / 26) % 26, 8'h61 + i / 676);
      last8 = 0;
      for (int j = 0; j < 4; j++) last8[8 * j +: 8] = text[3 - j];
      position = int'(tie_id(2, last8, 2)) & 3;
      if (position < 2 && count[position] < 5) begin
        add_text(set, count[0] + count[1], text);
        count[position]++;
      end
    end
    set.set_rows_log2(2, 2);
    refuse("a hash that needs a third row", set, "index rows read for one length class at one position: a hash needs a third row");

    // Refuse nine .php names tied to one row at once
    set = new();
    add_text(set, 0, ".php");
    add_text(set, 1, "x.php");
    add_text(set, 2, "1.php");
    add_text(set, 3, "up.php");
    add_text(set, 4, "sh.php");
    add_text(set, 5, "c99.php");
    add_text(set, 6, "r57.php");
    add_text(set, 7, "wso.php");
    add_text(set, 8, "cmd.php");
    refuse("nine tied .php names", set, "exact literals tied to one index row: 9 above 8");

    // Refuse eight .php and eight /php names on two adjacent rows
    set = new();
    add_text(set, 0, ".php");
    add_text(set, 1, "x.php");
    add_text(set, 2, "up.php");
    add_text(set, 3, "sh.php");
    add_text(set, 4, "c99.php");
    add_text(set, 5, "r57.php");
    add_text(set, 6, "wso.php");
    add_text(set, 7, "cmd.php");
    add_text(set, 8, "/php");
    add_text(set, 9, "a/php");
    add_text(set, 10, "b/php");
    add_text(set, 11, "ab/php");
    add_text(set, 12, "cd/php");
    add_text(set, 13, "abc/php");
    add_text(set, 14, "xyz/php");
    add_text(set, 15, "qrs/php");
    refuse("8 .php and 8 /php names", set, "exact literals tied to two adjacent index rows: 16 above 12");

    // Refuse one past the adjacent-row limit, 8 .php and 5 /php names
    set = php_set(0, 1, 0);
    add_text(set, 8, "/php");
    add_text(set, 9, "a/php");
    add_text(set, 10, "ab/php");
    add_text(set, 11, "abc/php");
    add_text(set, 12, "xyz/php");
    refuse("8 .php and 5 /php names", set, "exact literals tied to two adjacent index rows: 13 above 12");

    // Refuse 32,769 component records: 4,095 rules of eight and one of nine
    set = new(32'hD213_0002);
    for (int rule_id = 0; rule_id < 4096; rule_id++) begin
      r = new(rule_id);
      for (int k = 0; k < (rule_id == 4095 ? 9 : 8); k++)
        r.add(bytes_literal(spread_bytes(k == 8 ? 4096 : rule_id), k == 0 ? 0 : 16));
      set.add(r);
    end
    refuse("32,769 component records", set, "rule store words of an image: 16385 above 16384");

    // Refuse by size: 4,100 + 4,092 need 81 columns, and a two-byte literal makes 66
    set = mixed_set(4100, 4092, 0, 32'h0B0B_0004);
    refuse("4,100 + 4,092 literals", set, "literal store words of an image: 5184 above 4096 (81 columns at 64 lines)");
    set = mixed_set(4095, 4096, 1, 32'h0B0B_0005);
    refuse("1 + 4,096 + 4,095 literals", set, "literal store words of an image: 4224 above 4096 (66 columns at 64 lines)");

    // Refuse one column past the region: one of the 4,096 + 4,096 literals takes 16 bytes
    set = mixed_set(4096, 4096, 0, 32'h0B0B_0006, 16);
    refuse("4,096 + 4,096 literals, one of 16 bytes", set,
           "literal store words of an image: 4160 above 4096 (65 columns at 64 lines)");

    // Refuse an approximate and a one-byte literal of 8 records each
    set = new();
    add_text(set, 0, "abcd", LIT_APPROX, 8);
    add_text(set, 10, "x", LIT_EXACT, 8);
    refuse("approximate abcd and one-byte x of 8 records", set, "rule store words read at one position: 8 above 6");

    // Refuse a placement no key can fix: 4,050 literals ending in abcd take 4 rule words
    // each and can all match with the approximate abcd, so its column stays empty and
    // 63 columns of 256 lines are too few
    set = new();
    for (int rule_id = 0; rule_id < 4050; rule_id++) begin
      r = new(rule_id);
      for (int k = 0; k < 8; k++) begin
        position = (rule_id + 507 * k) % 4050;
        c = new(LIT_EXACT, $sformatf("%c%c%cKabcd", 8'h61 + position % 26, 8'h61 + (position / 26) % 26,
                                     8'h61 + position / 676), 0, k == 0 ? 0 : 8);
        r.add(c);
      end
      set.add(r);
    end
    r = new(4050);
    c = new(LIT_APPROX, "abcd");
    r.add(c);
    set.add(r);
    refuse("a rule placement no key can fix", set, "rule store banks at one position: ");
  endtask

  // Find the record of component k of a rule, all ones when the image has none
  function automatic bit [127:0] record_of(ppk_ruleset set, int id, int k);
    bit [127:0] rec;
    for (int i = 0; i < 2 * set.rule_words(); i++) begin
      rec = set.record(i);
      if (rec[11:0] == 12'(id) && rec[15:12] == 4'(k)) return rec;
    end
    return '1;
  endfunction

  // Check that the zero bits of every record of an image are clear
  function automatic bit zero_bits_clear(ppk_ruleset set);
    bit [127:0] rec;
    for (int i = 0; i < 2 * set.rule_words(); i++) begin
      rec = set.record(i);
      if (rec[18:17] != 0 || rec[127]) return 0;
    end
    return 1;
  endfunction

  // Check the end limit of the anchors and the link out's fields of the component record
  task automatic record_fields();
    ppk_ruleset set;
    ppk_rule rule;
    ppk_component comp;
    bit [127:0] rec;
    ppk_pkg::ppk_comp_rec_t engine_rec;
    string message;
    string name[7] = '{"offset only", "depth only", "within only", "within below offset plus depth",
                       "within above offset plus depth", "offset plus depth above 65,535",
                       "largest offset and depth"};
    int offset[7] = '{40, 50, 50, 50, 50, 60000, 65535};
    int depth[7] = '{0, 100, 0, 100, 100, 10000, 65535};
    int within_limit[7] = '{0, 0, 300, 120, 200, 0, 0};
    int limit[7] = '{0, 150, 300, 120, 150, 70000, 131070};

    // Build one anchored rule per case and two linked rules
    set = new();
    for (int i = 0; i < 7; i++) begin
      rule = new(200 + i);
      comp = literal(LIT_EXACT, $sformatf("anchor%0d", i));
      comp.offset = offset[i];
      comp.depth = depth[i];
      comp.within_limit = within_limit[i];
      rule.add(comp);
      set.add(rule);
    end
    rule = new(210);
    rule.add(literal(LIT_EXACT, "ab"));
    comp = literal(LIT_EXACT, "cd", 20, 200);
    comp.class_en = 1;
    comp.class_id = 3;
    rule.add(comp);
    set.add(rule);
    rule = new(211);
    rule.add(literal(LIT_EXACT, "ef"));
    rule.add(literal(LIT_EXACT, "gh", 0, 3000));
    set.add(rule);
    rule = new(212);
    rule.add(literal(LIT_EXACT, "ij"));
    rule.add(literal(LIT_EXACT, "kl", 1000, 4095));
    set.add(rule);
    message = set.build();
    check(message == "", "record field ruleset builds", message);

    // Check the end limit of each anchor case
    for (int i = 0; i < 7; i++) begin
      rec = record_of(set, 200 + i, 0);
      check(rec[80:65] == offset[i] && rec[97:81] == limit[i], $sformatf("end limit, %s", name[i]),
            $sformatf("offset %0d limit %0d, expected %0d", rec[80:65], rec[97:81], limit[i]));
    end

    // Check the link out of the first component and the link in of the last
    rec = record_of(set, 210, 0);
    check(!rec[16] && rec[51:50] == FORM_INTERVAL && rec[64:52] == 202 && rec[101:98] == 3 && rec[102] &&
          rec[114:103] == 20 && rec[126:115] == 180, "link out, gap 20 to 200 in class 3", $sformatf("%h", rec));
    rec = record_of(set, 210, 1);
    check(rec[16] && rec[20:19] == FORM_INTERVAL && rec[32:21] == 20 && rec[44:33] == 200 && rec[48:45] == 3 &&
          rec[49] && rec[127:50] == 0, "link in of the last component, link out zero", $sformatf("%h", rec));
    rec = record_of(set, 211, 0);
    check(rec[114:103] == 0 && rec[126:115] == 3000 && rec[64:52] == 3002 && !rec[102],
          "exact gap width 3,000 of gap 0 to 3,000", $sformatf("%h", rec));
    rec = record_of(set, 212, 0);
    check(rec[114:103] == 1000 && rec[126:115] == 3095 && rec[64:52] == 4097,
          "gap minimum 1,000 and width 3,095 of gap 1,000 to 4,095", $sformatf("%h", rec));
    check(zero_bits_clear(set), "zero bits of every record clear");

    // Decode records through the engine's own record type
    engine_rec = ppk_pkg::ppk_comp_rec_t'(record_of(set, 210, 0));
    check(engine_rec.gap_min_out == 20 && engine_rec.gap_span_out == 180 && engine_rec.class_out == 3 &&
          engine_rec.class_en_out && engine_rec.horizon_out == 202 && engine_rec.form_out == ppk_pkg::FORM_INTERVAL,
          "engine decode of the link out");
    engine_rec = ppk_pkg::ppk_comp_rec_t'(record_of(set, 205, 0));
    check(engine_rec.offset_start == 60000 && engine_rec.end_limit == 70000 && engine_rec.reserved_flags == 0 &&
          !engine_rec.reserved_top, "engine decode of the end limit");
    check(ppk_pkg::IMAGE_VERSION == IMAGE_VERSION && IMAGE_VERSION == 4, "image version 4 in the builder and the engine");
  endtask

  // Buckets of a length class, from the image header
  function automatic bit [15:0] class_buckets(ppk_ruleset set, int len_class);
    bit [15:0] mask;
    mask = 0;
    for (int k = set.first_bucket(len_class); k < set.first_bucket(len_class + 1); k++) mask[k] = 1'b1;
    return mask;
  endfunction

  // Bucket counts of the builder's rule for the last ruleset given to rule_split
  int rule_count[BUCKET_GROUPS];

  // Expected firings per KiB of a group over its buckets
  function automatic real expected_firing(int literals, int group, int buckets);
    real share;
    if (literals == 0) return 0.0;
    share = 1.0 - $pow(255.0 / 256.0, real'(literals) / real'(buckets));
    return 1024.0 * real'(buckets) * $pow(share, real'(group + 1));
  endfunction

  // Work out the builder's split by trying every split in rising order, keeping the least
  // firing and, on a tie, the one with more buckets on the lowest group that differs
  task automatic rule_split(ppk_ruleset set);
    int literals[BUCKET_GROUPS];
    int present[BUCKET_GROUPS];
    int counts[BUCKET_GROUPS];
    int groups;
    int tail;
    int i;
    real total;
    real best;
    bit better;
    for (int g = 0; g < BUCKET_GROUPS; g++) begin
      literals[g] = 0;
      rule_count[g] = 0;
    end
    for (int l = 0; l < set.lt_size; l++)
      if (lt_kind[set.lt_base + l] != KIND_APPROX && lt_len[set.lt_base + l] >= 2)
        literals[bucket_group_of(lt_len[set.lt_base + l])]++;
    groups = 0;
    for (int g = 0; g < BUCKET_GROUPS; g++)
      if (literals[g] > 0) begin
        present[groups] = g;
        groups++;
      end
    if (groups == 0) return;

    for (int j = 0; j < groups; j++) counts[j] = 1;
    counts[groups - 1] = 16 - groups + 1;
    best = -1.0;
    i = 0;
    while (i >= 0) begin
      total = 0.0;
      for (int j = 0; j < groups; j++) total += expected_firing(literals[present[j]], present[j], counts[j]);
      better = best < 0.0 || total < best;
      if (total == best)
        for (int j = groups - 1; j >= 0; j--)
          if (counts[j] != rule_count[present[j]]) better = counts[j] > rule_count[present[j]];
      if (better) begin
        best = total;
        for (int j = 0; j < groups; j++) rule_count[present[j]] = counts[j];
      end

      // Step to the next split
      i = groups - 2;
      tail = counts[groups - 1];
      while (i >= 0 && tail <= groups - 1 - i) begin
        tail += counts[i];
        i--;
      end
      if (i >= 0) begin
        counts[i]++;
        for (int j = i + 1; j < groups - 1; j++) counts[j] = 1;
        counts[groups - 1] = tail - 1 - (groups - 2 - i);
      end
    end
  endtask

  // Check the header's split against the builder's rule
  task automatic split_check(string name, ppk_ruleset set);
    bit [255:0] header;
    int first;
    bit ok;
    bit present;
    string detail;
    header = set.image_beat(0);
    rule_split(set);
    ok = header[159] == 0 && set.first_bucket(4) == 16;
    detail = $sformatf("f_1 %0d f_2 %0d f_3 %0d, groups", set.first_bucket(1), set.first_bucket(2), set.first_bucket(3));
    for (int g = 0; g < BUCKET_GROUPS; g++) detail = {detail, $sformatf(" %0d", rule_count[g])};
    for (int c = 0; c < 4; c++) begin
      first = 0;
      present = 0;
      for (int g = 0; g < class_first_group(c); g++) first += rule_count[g];
      for (int g = class_first_group(c); g < class_first_group(c + 1); g++) if (rule_count[g] > 0) present = 1;
      if (set.first_bucket(c) != first || header[207 + 16 * c] != present) ok = 0;
    end
    check(ok, {name, ": bucket split by least expected firing, a bucket for every present group"}, detail);
    $display("  %s", detail);
  endtask

  // Check that every literal fires a bucket of its own class at its last byte, from a
  // flow start and behind filler, and that class-2 lengths keep apart
  task automatic ends_check(string name, ppk_ruleset set);
    bit [127:0] state;
    bit [15:0] fire;
    bit [15:0] mask;
    int n;
    int off;
    int folded;
    int previous;
    int missed;
    int lengths[16];
    bit mixed;
    missed = 0;
    for (int k = 0; k < 16; k++) lengths[k] = 0;
    for (int l = 0; l < set.lt_size; l++) begin
      if (lt_kind[set.lt_base + l] == KIND_APPROX || lt_len[set.lt_base + l] < 2) continue;
      n = lt_len[set.lt_base + l];
      off = lt_off[set.lt_base + l];
      mask = class_buckets(set, len_class_of(n));
      if (len_class_of(n) == 2) lengths[set.bucket_of(l)] |= 1 << (n - 4);
      for (int start = 0; start < 2; start++) begin
        state = 0;
        previous = 0;
        if (start == 1) begin
          state = '1;
          for (int i = 0; i < 9; i++) begin
            folded = set.fold(8'h30 + i);
            state = ppk_ref_prefilter_next(set, state, previous, folded);
            previous = folded;
          end
        end
        for (int i = 0; i < n; i++) begin
          folded = set.fold(lt_bytes[off + i]);
          fire = ppk_ref_prefilter_fire(set, state, previous, folded);
          state = ppk_ref_prefilter_next(set, state, previous, folded);
          previous = folded;
        end
        if ((fire & mask) == 0) missed++;
      end
    end
    check(missed == 0, {name, ": every literal end fires a bucket of its class"}, $sformatf("%0d misses", missed));
    mixed = 0;
    for (int k = set.first_bucket(2); k < set.first_bucket(3); k++) if (lengths[k] & (lengths[k] - 1)) mixed = 1;
    check(!mixed, {name, ": class-2 lengths in buckets of their own"});
  endtask

  // Distinct random lower-case literals of shortest to 12 letters, as perf_scan_text draws
  // them from 8
  string text_literal[2048];
  int text_head[4096];
  int text_next[2048];

  function automatic int text_hash(string text);
    int h;
    h = 0;
    for (int i = 0; i < text.len(); i++) h = (h * 31 + text[i]) % 4096;
    return h;
  endfunction

  function automatic ppk_ruleset text_set(int shortest);
    ppk_ruleset set;
    ppk_rule r;
    ppk_component c;
    string text;
    byte letter;
    bit taken;
    int h;
    for (int i = 0; i < 4096; i++) text_head[i] = -1;
    for (int n = 0; n < 2048; n++) begin
      do begin
        text = "";
        for (int i = $urandom_range(12, shortest); i > 0; i--) begin
          letter = byte'($urandom_range(8'h7A, 8'h61));
          text = {text, string'(letter)};
        end
        h = text_hash(text);
        taken = 0;
        for (int m = text_head[h]; m >= 0; m = text_next[m]) if (text_literal[m] == text) taken = 1;
      end while (taken);
      text_literal[n] = text;
      text_next[n] = text_head[h];
      text_head[h] = n;
    end
    set = new(32'h5CA7_0001);
    for (int rule_id = 0; rule_id < 1024; rule_id++) begin
      r = new(rule_id);
      c = literal(LIT_EXACT, text_literal[2 * rule_id]);
      r.add(c);
      c = literal(LIT_EXACT, text_literal[2 * rule_id + 1], 0, 200);
      c.form = LINK_INTERVAL;
      r.add(c);
      set.add(r);
    end
    return set;
  endfunction

  // Positions of random lower-case letters where a bucket fires, from a flow start
  function automatic int text_fired(ppk_ruleset set, int bytes);
    bit [127:0] state;
    bit [15:0] fire;
    int folded;
    int previous;
    int fired;
    fired = 0;
    state = 0;
    previous = 0;
    for (int i = 0; i < bytes; i++) begin
      folded = set.fold($urandom_range(8'h7A, 8'h61));
      fire = ppk_ref_prefilter_fire(set, state, previous, folded);
      state = ppk_ref_prefilter_next(set, state, previous, folded);
      previous = folded;
      if (fire != 0) fired++;
    end
    return fired;
  endfunction

  // Share of random lower-case positions where the prefilter fires on the perf_scan_text ruleset
  task automatic text_fire_check();
    ppk_ruleset set;
    string message;
    int fired;
    int bytes;
    real share;
    int seed;
    seed = 43;
    void'($urandom(seed));
    set = text_set(8);
    message = set.build();
    check(message == "", "perf_scan_text ruleset builds", message);
    split_check("perf_scan_text ruleset", set);
    ends_check("perf_scan_text ruleset", set);
    bytes = 65536;
    fired = text_fired(set, bytes);
    share = 100.0 * real'(fired) / real'(bytes);
    $display("  prefilter fires at %0d of %0d random lower-case positions, %0.3f%%, %0.2f candidates per KiB", fired,
             bytes, share, 1024.0 * real'(fired) / real'(bytes));
    check(share <= 1.0, "prefilter fires at 1% of random lower-case positions or fewer", $sformatf("%0.3f%%", share));
  endtask

  // Candidates per KiB of random lower-case letters on four draws of literals of 4 to 12
  // letters. The limit is 150 because the verifier takes one candidate a cycle while a
  // lane scans a KiB in 256 cycles, and the scan rate on such text drops below 14 bytes
  // per cycle at about 200 candidates per KiB.
  task automatic short_fire_check();
    ppk_ruleset set;
    string message;
    string detail;
    int fired;
    int bytes;
    real rate;
    real most;
    int seed;
    bytes = 65536;
    most = 0.0;
    detail = "";
    for (int draw = 1; draw <= 4; draw++) begin
      seed = draw;
      void'($urandom(seed));
      set = text_set(4);
      message = set.build();
      check(message == "", $sformatf("draw %0d of 4 to 12 letters builds", draw), message);
      split_check($sformatf("draw %0d of 4 to 12 letters", draw), set);
      ends_check($sformatf("draw %0d of 4 to 12 letters", draw), set);
      fired = text_fired(set, bytes);
      rate = 1024.0 * real'(fired) / real'(bytes);
      $display("  draw %0d: prefilter fires at %0d of %0d random lower-case positions, %0.2f candidates per KiB", draw,
               fired, bytes, rate);
      detail = {detail, $sformatf(" %0.2f", rate)};
      if (rate > most) most = rate;
    end
    check(most <= 150.0, "literals of 4 to 12 letters fire at 150 candidates per KiB or fewer", detail);
  endtask

  // Header faults the placement check must refuse, one at a time
  task automatic split_faults();
    ppk_ruleset set;
    string message;
    int bad_first[6] = '{5, 2, 2, 31, 0, 0};
    int bad_second[6] = '{3, 9, 4, 31, 0, 0};
    int bad_third[6] = '{8, 6, 17, 31, 0, 16};
    ppk_bytes data;
    bit [15:0] saved;
    bit [15:0] field;
    bit refused;
    set = php_set(1, 1, 0);
    message = set.build();
    check(message == "" && set.class_present(2) && set.class_present(3), "build of paths and .php names", message);
    data = set.image;
    saved[7:0] = data.get(18);
    saved[15:8] = data.get(19);
    refused = 1;
    for (int f = 0; f < 6; f++) begin
      field = saved;
      field[14:0] = {5'(bad_third[f]), 5'(bad_second[f]), 5'(bad_first[f])};
      data.set(18, field[7:0]);
      data.set(19, field[15:8]);
      message = set.check_placement();
      $display("  f_1 %0d f_2 %0d f_3 %0d: %s", bad_first[f], bad_second[f], bad_third[f], message);
      if (message.len() < 14 || message.substr(0, 12) != "image header:") refused = 0;
    end
    field = saved;
    field[15] = 1'b1;
    data.set(19, field[15:8]);
    message = set.check_placement();
    if (message != "image header: reserved bit 159 set") refused = 0;
    data.set(18, saved[7:0]);
    data.set(19, saved[15:8]);
    check(refused && set.check_placement() == "", "placement check refuses a broken bucket split");
  endtask

  initial begin
    string message;
    string text;
    int count;
    bit ok;
    bit [255:0] beat;
    bit [63:0] entry;
    bit [127:0] rec;
    bit [127:0] state;
    bit [15:0] fire;
    bit [31:0] value;
    int row;
    int found;
    bit [63:0] last8;
    int folded;
    int previous;
    ppk_ruleset set;
    ppk_ruleset big;
    int ends[64];
    ppk_ref_job_result job_two;
    ppk_ref_job_result whole;
    ppk_bytes job_bytes;
    int position;
    int seed;
    ppk_ref_job_result got;

    $display("Model self-test");

    // Check window and counter forms on self-overlapping prefixes
    $display("-- gap forms");
    set = two_part(1, LIT_EXACT, "ababa", LIT_EXACT, "cde", 0, 0);
    scan("ababa cde window", set, "abababacde", "1@9 ");
    set = two_part(2, LIT_EXACT, "ab", LIT_EXACT, "cde", 0, 1);
    scan("ab cde window", set, "ababacde", "2@7 ");
    set = two_part(1, LIT_EXACT, "ababa", LIT_EXACT, "cde", 0, 0, LINK_COUNTER);
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("abababacde"), 1, 0, 0, 1, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "1@9 " && ignores(result, FLAG_RETRIGGER) && result.expected_flags == 0,
          "ababa cde counter may flag", match_list(result));
    rec = set.record(0);
    check(rec[51:50] == FORM_COUNTER && rec[15:12] == 0, "ababa cde counter marked in the image");
    set = two_part(2, LIT_EXACT, "ab", LIT_EXACT, "cde", 0, 1, LINK_COUNTER);
    scan("ab cde counter list", set, "ababacde", "2@7 ");

    // Check approximate literals at distance one
    $display("-- approximate literal");
    set = new();
    rule = new(7);
    comp = literal(LIT_APPROX, "abcd");
    rule.add(comp);
    set.add(rule);
    rule = new(70);
    comp = literal(LIT_EXACT, "#");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    check(message == "", "approximate ruleset builds", message);
    scan("abcd vs acd", set, "--acd--", "7@4 ");
    scan("abcd vs abd", set, "--abd--", "7@4 ");
    scan("abcd vs axcd", set, "--axcd--", "7@5 ");
    scan("abcd vs abxd", set, "--abxd--", "7@5 ");
    scan("abcd vs aybcd", set, "--aybcd--", "7@6 ");
    scan("abcd vs abycd", set, "--abycd--", "7@6 ");
    scan("abcd vs axyd", set, "--axyd--", "");
    scan("abcd vs ad", set, "--ad--", "");

    // Check the design review cases
    $display("-- design review cases");
    set = new();
    rule = new(3);
    comp = literal(LIT_EXACT, "ab");
    rule.add(comp);
    comp = literal(LIT_EXACT, "cd", 0, 4);
    comp.class_en = 1;
    comp.class_id = 0;
    rule.add(comp);
    set.add(rule);
    message = set.build();
    scan("DR-01 ab 12 cd", set, "ab12cd", "3@5 ");
    scan("DR-01 ab 1x cd", set, "ab1xcd", "");
    set = new();
    for (int b = 0; b < 256; b++) set.set_byte_class(b, set.byte_class(b) | ((b != 13 && b != 10) ? 16'h0010 : 16'h0));
    rule = new(4);
    comp = literal(LIT_EXACT, "GET");
    rule.add(comp);
    comp = literal(LIT_EXACT, "x\r\n", 0, 20);
    comp.class_en = 1;
    comp.class_id = 4;
    rule.add(comp);
    set.add(rule);
    message = set.build();
    scan("DR-01 class excludes the next literal", set, "GET abc x\r\n", "4@10 ");
    scan("DR-01 class fails in the gap", set, "GET a\nc x\r\n", "");
    text = {"abc", repeat_byte("-", 62), "xyz"};
    set = two_part(5, LIT_EXACT, "abc", LIT_EXACT, "xyz", 0, 62);
    scan("DR-02 62 bytes between", set, text, "5@67 ");
    rec = set.record(0);
    check(rec[51:50] == FORM_INTERVAL && rec[64:52] == 65, "DR-02 interval form past horizon 63",
          $sformatf("form %0d horizon %0d", rec[51:50], rec[64:52]));
    text = {"abc", repeat_byte("-", 63), "xyz"};
    scan("DR-02 63 bytes between", set, text, "");
    set = two_part(6, LIT_EXACT, "abc", LIT_EXACT, "xyz", 0, 60);
    text = {"abc", repeat_byte("-", 60), "xyz"};
    scan("DR-02 bitmap at horizon 63", set, text, "6@65 ");
    rec = set.record(0);
    check(rec[51:50] == FORM_BITMAP && rec[64:52] == 63, "DR-02 bitmap form at horizon 63");
    set = two_part(8, LIT_EXACT, "GET ", LIT_APPROX, "abcd", 0, 0);
    scan("DR-04 GET acd", set, "GET acd", "8@6 ");
    scan("DR-04 GET xabcd", set, "GET xabcd", "8@8 ");
    set = two_part(9, LIT_EXACT, "GE", LIT_APPROX, "abcd", 0, 0);
    scan("DR-04 GE then abcd over GETacd", set, "GETacd", "");

    // Check a literal split across two jobs at every alignment
    $display("-- literal across jobs");
    set = new();
    rule = new(11);
    comp = literal(LIT_NOCASE, "hello world");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    ok = 1;
    for (int split = 1; split < 11; split++) begin
      text = "xxHELLO world yy";
      flow = new();
      payload = new();
      for (int i = 0; i < 2 + split; i++) payload.push(text[i]);
      result = ppk_ref_run_job(set, flow, 1000, payload, 1, 0, 2, 5, 32'hFFFF_FFFF, 0);
      if (result.num_matches() != 0) ok = 0;
      payload = new();
      for (int i = 2 + split; i < text.len(); i++) payload.push(text[i]);
      result = ppk_ref_run_job(set, flow, 1002 + split, payload, 0, 0, 2, 5, 32'hFFFF_FFFF, 0);
      if (match_list(result) != "11@1012 " || result.expected_flags != 0) ok = 0;
    end
    check(ok, "nocase literal split at each of 10 points");

    // Check anchors
    $display("-- anchors");
    set = new();
    rule = new(12);
    comp = literal(LIT_EXACT, "abc");
    comp.offset = 10;
    comp.depth = 5;
    rule.add(comp);
    set.add(rule);
    rule = new(13);
    comp = literal(LIT_EXACT, "xy");
    comp.within_limit = 20;
    rule.add(comp);
    set.add(rule);
    message = set.build();
    scan("offset and depth", set, "abc-------abcabc---", "12@12 ");
    scan("within", set, "xy----------------xyxy", "13@1 13@19 ");

    // Check the flow context rules
    $display("-- flow contexts");
    set = two_part(20, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 10);
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("xxabcdef"), 1, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@5 " && result.expected_flags == 0 && result.scan_hi == 8, "first job");
    result = ppk_ref_run_job(set, flow, 6, bytes_of("efXcdab"), 0, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0008 && result.scan_lo == 8 && result.scan_hi == 13 && match_list(result) == "20@10 ",
          "overlap trimmed, first copy wins", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 9, bytes_of("cZab!"), 0, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0018 && result.overlap_mismatch == 1 && result.scan_lo == 13,
          "overlap mismatch counted", $sformatf("flags %h count %0d", result.expected_flags, result.overlap_mismatch));
    result = ppk_ref_run_job(set, flow, 20, bytes_of("cd"), 0, 0, 1, 3, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0004 && result.num_matches() == 0, "gap restarts the flow");
    result = ppk_ref_run_job(set, flow, 22, bytes_of("abc"), 0, 0, 1, 4, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0020, "state reset on a new epoch");
    result = ppk_ref_run_job(set, flow, 25, bytes_of("d"), 0, 0, 1, 4, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@25 ", "state reset keeps the history", match_list(result));
    result = ppk_ref_run_job(set, flow, 26, bytes_of("abab"), 0, 0, 1, 5, 32'hFFFF_FFFF, 0);
    result = ppk_ref_run_job(set, flow, 30, bytes_of("cd"), 0, 0, 1, 5, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@31 ", "ends after the reset point chain");
    result = ppk_ref_run_job(set, flow, 32, bytes_of("ab"), 0, 0, 1, 5, 32'hFFFF_FFFF, 0);
    result = ppk_ref_run_job(set, flow, 34, bytes_of("cd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.num_matches() == 0, "a component before the reset point does not count");

    // Check a job wholly inside the overlap that a payload error stopped
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("xxabcdef"), 1, 0, 1, 6, 32'hFFFF_FFFF, 0);
    result = ppk_ref_run_job(set, flow, 2, bytes_of("abXd"), 0, 0, 1, 6, 0, 0);
    check(expects(result, FLAG_OVERLAP) && ignores(result, FLAG_OVERLAP_MISMATCH) && ignores(result, FLAG_DMA_ERROR),
          "stopped job in the overlap may leave its mismatch unread",
          $sformatf("flags %h don't care %h", result.expected_flags, result.dont_care_flags));
    result = ppk_ref_run_job(set, flow, 2, bytes_of("abcd"), 0, 0, 1, 6, 0, 0);
    check(!expects(result, FLAG_OVERLAP_MISMATCH) && !ignores(result, FLAG_OVERLAP_MISMATCH),
          "stopped job with equal overlap bytes sets no mismatch",
          $sformatf("flags %h don't care %h", result.expected_flags, result.dont_care_flags));
    result = ppk_ref_run_job(set, flow, 2, bytes_of("abXd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0018 && !ignores(result, FLAG_OVERLAP_MISMATCH) && flow.next_offset == 8,
          "whole job in the overlap compares every byte",
          $sformatf("flags %h don't care %h", result.expected_flags, result.dont_care_flags));

    // Check a job whose last byte is at 2^32 - 1, and a later job of its flow
    flow = new();
    result = ppk_ref_run_job(set, flow, 32'hFFFF_FFF8, bytes_of("xxxxabcd"), 1, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "20@4294967295 " && result.expected_flags == 0 &&
          result.scan_hi == 64'h1_0000_0000 && flow.next_offset == 64'h1_0000_0000,
          "job up to the last stream offset", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 32'hFFFF_FFFC, bytes_of("abcd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0008 && result.num_matches() == 0 && result.scan_lo == result.scan_hi,
          "later job of the flow lies before the next expected offset",
          $sformatf("flags %h %s", result.expected_flags, match_list(result)));

    // Check loss tracking on a single-component rule, which makes no tracker entry
    set = new();
    rule = new(21);
    comp = literal(LIT_EXACT, "cd");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    flow = new();
    result = ppk_ref_run_job(set, flow, 100, bytes_of("abcdabcd"), 1, 0, 1, 6, 3, 0);
    check(result.aborted && result.scan_hi == 103 && ignores(result, FLAG_DMA_ERROR) && match_list(result) == "",
          "short scan after an abort");
    result = ppk_ref_run_job(set, flow, 102, bytes_of("Xcdab"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 16'h0818 && result.scan_lo == 103 && match_list(result) == "21@104 ",
          "state loss after the abort", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 107, bytes_of("cd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 1);
    check(result.expected_flags == 16'h0400 && match_list(result) == "21@108 " && flow.next_offset == 107,
          "context error scans empty and saves nothing", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 107, bytes_of("cd"), 0, 1, 1, 6, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "21@108 " && result.expected_flags == 16'h0800 && !flow.valid,
          "flow end invalidates", $sformatf("flags %h %s", result.expected_flags, match_list(result)));
    result = ppk_ref_run_job(set, flow, 109, bytes_of("dcd"), 0, 0, 1, 6, 32'hFFFF_FFFF, 0);
    check(result.expected_flags == 0 && match_list(result) == "21@111 " && result.restarts, "job after flow end starts empty");

    // Check limits refused by build()
    $display("-- limits");
    set = new();
    rule = new(1);
    comp = literal(LIT_EXACT, repeat_byte("a", 65));
    rule.add(comp);
    set.add(rule);
    refuse("exact literal of 65 bytes", set, "exact literal length: 65 outside 1 to 64");
    set = new();
    rule = new(1);
    comp = literal(LIT_APPROX, "abc");
    rule.add(comp);
    comp = literal(LIT_EXACT, "z");
    rule.add(comp);
    set.add(rule);
    refuse("approximate literal of 3 bytes", set, "approximate literal length: 3 outside 4 to 32");
    set = new();
    rule = new(1);
    for (int k = 0; k < 17; k++) begin
      comp = literal(LIT_EXACT, "ab", 0, 1);
      rule.add(comp);
    end
    set.add(rule);
    refuse("17 components", set, "components per rule: 17 above 16");
    set = new();
    for (int r = 0; r < 9; r++) begin
      rule = new(r);
      comp = literal(LIT_EXACT, "abc");
      rule.add(comp);
      set.add(rule);
    end
    refuse("9 records on one literal", set, "component records per literal: 9 above 8");
    set = two_part(1, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 4096);
    refuse("gap of 4096", set, "gap maximum: 4096 above 4095");
    set = new();
    rule = new(1);
    comp = literal(LIT_EXACT, "ab");
    comp.offset = 65536;
    rule.add(comp);
    set.add(rule);
    refuse("anchor of 65536", set, "anchors: offset 65536, depth 0, within 0 outside 0 to 65535");
    set = two_part(1, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 62, LINK_BITMAP);
    refuse("bitmap at horizon 64", set, "bitmap form: horizon 64 above 63");
    set = new();
    rule = new(4096);
    comp = literal(LIT_EXACT, "ab");
    rule.add(comp);
    set.add(rule);
    refuse("rule number 4096", set, "rule number");
    set = new();
    count = 0;
    for (int r = 0; r < 17; r++) begin
      rule = new(r);
      if (r < 8) text = "a";
      else if (r < 16) text = "ba";
      else text = "cba";
      comp = literal(LIT_EXACT, text);
      rule.add(comp);
      set.add(rule);
    end
    refuse("17 records at one position", set, "rule store words read at one position");

    // Accept twelve records at one position. Thirteen records take at least seven rule
    // store words, so the rule word limit refuses them before the event limit.
    for (int extra = 0; extra < 2; extra++) begin
      set = new();
      for (int r = 0; r < 12 + extra; r++) begin
        rule = new(r);
        if (r < 8) text = "a";
        else if (r < 12) text = "ba";
        else text = "cba";
        comp = literal(LIT_EXACT, text);
        rule.add(comp);
        set.add(rule);
      end
      if (extra == 0) begin
        message = set.build();
        check(message == "" && set.events_per_position() == 12, "12 records at one position",
              $sformatf("build returned '%s'", message));
      end else begin
        refuse("13 records at one position", set, "rule store words read at one position: 7 above 6");
        check(set.events_per_position() == 13, "13 events counted at one position",
              $sformatf("%0d events", set.events_per_position()));
      end
    end

    // Four literals of one tail have four fingerprints, so one position reads one word
    set = new();
    for (int r = 0; r < 4; r++) begin
      rule = new(r);
      if (r == 0) text = "index.php";
      else if (r == 1) text = "admin.php";
      else if (r == 2) text = "login.php";
      else text = "shell.php";
      comp = literal(LIT_EXACT, text);
      rule.add(comp);
      set.add(rule);
    end
    accept("four literals of one tail", set);
    check(set.lit_words_most == 1, "four literals of one tail read one word", $sformatf("%0d", set.lit_words_most));

    // Accept approximate literals that can end together
    set = new();
    for (int r = 0; r < 3; r++) begin
      rule = new(r);
      if (r == 0) text = "abcdef";
      else if (r == 1) text = "abcdxf";
      else text = "abcdyf";
      comp = literal(LIT_APPROX, text);
      rule.add(comp);
      set.add(rule);
    end
    message = set.build();
    check(message == "", "three approximate literals that can end together", $sformatf("build returned '%s'", message));

    // Place a 64-byte literal within three store words
    set = new();
    for (int r = 0; r < 4; r++) begin
      rule = new(r);
      if (r < 3) text = $sformatf("short%0d", r);
      else text = {repeat_byte("L", 60), "tail"};
      comp = literal(LIT_EXACT, text);
      rule.add(comp);
      set.add(rule);
    end
    message = set.build();
    ok = message == "";
    found = 0;
    for (int r = 0; r < (1 << set.class_rows_log2(3)) && ok; r++)
      for (int i = 0; i < 4; i++) begin
        entry = set.index_entry(3, r, i);
        if (entry[6:1] == 6'd63) begin
          found++;
          if ((8 * (entry[45:32] % 4) + 64 + 31) / 32 > 3) ok = 0;
          for (int j = 0; j < 64; j++)
            if (set.image_byte(32 * set.lit_beat() + 8 * entry[45:32] + j) != text[j]) ok = 0;
        end
      end
    check(ok && found == 1, "64-byte literal within three words", message);

    set = new();
    for (int r = 0; r < 10; r++) begin
      rule = new(r);
      comp = literal(LIT_EXACT, $sformatf("lit%0d", r));
      rule.add(comp);
      set.add(rule);
    end
    set.set_rows_log2(1, 0);
    set.set_rows_log2(2, 12);
    refuse("twelve rows log2", set, "index rows of a present length class: 2^12 outside 2^1 to 2^11");
    set = new();
    rule = new(1);
    comp = literal(LIT_APPROX, "abcd");
    rule.add(comp);
    set.add(rule);
    message = set.build();
    beat = set.image_beat(0);
    check(message == "" && beat[111:96] == 0 && beat[255:192] == 0 && set.lit_words() == 0,
          "approximate literal alone, no index class", message);
    set = new();
    for (int r = 0; r < 65; r++) begin
      rule = new(r);
      comp = literal(LIT_APPROX, $sformatf("appr%02d", r));
      rule.add(comp);
      comp = literal(LIT_EXACT, "q");
      if (r == 0) rule.add(comp);
      set.add(rule);
    end
    refuse("65 approximate literals", set, "approximate literals");

    // Check the index, ties, counts and placement
    $display("-- index, ties and placement");
    package_cross_check();
    fingerprint_check();
    tie_check();
    index_acceptance();
    index_refusal();
    placement_faults();
    random_placements();

    // Decode a built image back
    $display("-- image format");
    big = new(32'hCAFE_0123);
    for (int r = 0; r < 40; r++) begin
      rule = new(100 + r);
      text = signature(r);
      if (r % 3 == 0) comp = literal(LIT_NOCASE, text);
      else comp = literal(LIT_EXACT, text);
      comp.offset = r;
      rule.add(comp);
      if (r % 10 == 1) text = "Q";
      else text = $sformatf("t%0d", r % 8);
      comp = literal(LIT_EXACT, text, 1, 2 + r);
      comp.class_en = 1;
      comp.class_id = 3;
      rule.add(comp);
      if (r % 10 == 0) begin
        comp = literal(LIT_APPROX, "needle", 0, 100);
        rule.add(comp);
      end
      big.add(rule);
    end
    message = big.build();
    check(message == "", "forty-rule image builds", message);
    beat = big.image_beat(0);
    check(beat[31:0] == 32'h494B_5050 && beat[63:32] == 4 && beat[95:64] == big.key_used(), "header magic, version, key");
    check(beat[111:96] == 49 && beat[127:112] == 40 && beat[143:128] == 1, "header counts",
          $sformatf("literals %0d rules %0d approx %0d", beat[111:96], beat[127:112], beat[143:128]));
    check(beat[159] == 0 && beat[175:160] == big.lit_words() && beat[191:176] == big.rule_words() &&
          big.image_size() == 32 * (1 + 64 + 128 + 2 + big.lit_words() + big.rule_words()), "header sizes and image length");
    ok = 1;
    for (int c = 0; c < 4; c++)
      if (beat[207 + 16 * c] != big.class_present(c) || (big.class_present(c) &&
          (beat[192 + 16 * c +: 4] != big.class_rows_log2(c) || beat[196 + 16 * c +: 3] != big.class_columns_log2(c) ||
           beat[199 + 16 * c +: 6] != big.class_first_column(c))))
        ok = 0;
    check(ok && big.class_present(0) && !big.class_present(1) && !big.class_present(2) && big.class_present(3),
          "header class layouts");
    check(big.check_placement() == "", "placement check of the forty-rule image", big.check_placement());
    entry = big.decoder_entry("Q");
    check(entry[15:0] == 16'h800A && entry[23:16] == "q" && entry[24] && entry[51:48] == 4, "decoder entry of Q",
          $sformatf("%h", entry));
    entry = big.decoder_entry("S");
    check(entry[23:16] == "s" && !entry[24], "decoder entry of S folds");
    entry = big.decoder_entry("Q");
    rec = big.record(entry[47:32]);
    check(rec[11:0] == 101 && rec[15:12] == 1 && rec[16] && rec[32:21] == 1 && rec[44:33] == 3 && rec[48:45] == 3 &&
          rec[49], "one-byte literal record", $sformatf("%h", rec));

    // Look a literal up by its hash and fingerprint
    text = signature(17);
    last8 = 0;
    for (int j = 0; j < 8; j++) last8[8 * j +: 8] = big.fold(text[text.len() - 1 - j]);
    row = big.class_row_of(3, last8);
    found = -1;
    for (int step = 0; step < 2; step++) begin
      for (int i = 0; i < 4; i++) begin
        entry = big.index_entry(3, (row + step) % (1 << big.class_rows_log2(3)), i);
        if (found < 0 && entry[6:1] == text.len() - 1 && entry[31:8] == big.fingerprint_of(last8, 8)) begin
          found = i;
          value = entry[31:0];
          rec = entry;
        end
      end
      entry = big.index_entry(3, row, 0);
      if (found >= 0 || !entry[0]) step = 2;
    end
    check(found >= 0, "index lookup by the hash and fingerprint finds sig17");
    if (found >= 0) begin
      entry = rec[63:0];
      ok = 1;
      for (int j = 0; j < text.len(); j++)
        if (big.image_byte(32 * big.lit_beat() + 8 * entry[45:32] + j) != text[j]) ok = 0;
      check(ok, "literal bytes at the entry's granule");
      rec = big.record(entry[60:46]);
      check(rec[11:0] == 117 && rec[15:12] == 0 && !rec[16] && rec[80:65] == 17 && rec[51:50] == FORM_BITMAP &&
            rec[64:52] == 19 + 2, "component record of sig17", $sformatf("%h", rec));
    end
    check(zero_bits_clear(big), "zero bits of the forty-rule records clear");
    record_fields();

    // Check that every literal fires its bucket at its last byte
    $display("-- prefilter");
    text = "SIG0_ xx";
    ok = 1;
    count = 0;
    for (int r = 0; r < 40; r += 3) begin
      text = {text, "..", signature(r)};
      ends[count] = text.len() - 1;
      count++;
      text = {text, $sformatf(".t%0d", r % 8)};
      ends[count] = -(text.len() - 1);
      count++;
    end
    state = '1;
    previous = 0;
    found = 0;
    for (int i = 0; i < text.len(); i++) begin
      folded = big.fold(text[i]);
      fire = ppk_ref_prefilter_fire(big, state, previous, folded);
      state = ppk_ref_prefilter_next(big, state, previous, folded);
      previous = folded;
      for (int j = 0; j < count; j++) begin
        if (ends[j] == i && (fire & class_buckets(big, 3)) == 0) ok = 0;
        if (ends[j] == -i && (fire & class_buckets(big, 0)) == 0) ok = 0;
        if (ends[j] == i || ends[j] == -i) found++;
      end
    end
    check(ok && found == count, "buckets of the literal's class fire at literal ends",
          $sformatf("%0d of %0d ends seen", found, count));

    // Check the split and the bucket of every literal on rulesets of each class mix
    split_check("forty-rule image", big);
    ends_check("forty-rule image", big);
    set = php_set(1, 1, 0);
    message = set.build();
    check(message == "", "paths and .php names build", message);
    split_check("paths and .php names", set);
    ends_check("paths and .php names", set);
    set = php_set(0, 1, 0);
    message = set.build();
    check(message == "", ".php names alone build", message);
    split_check(".php names alone", set);
    ends_check(".php names alone", set);
    set = mixed_set(6, 40, 12, 32'h0BAD_5EED);
    message = set.build();
    check(message == "", "two-byte, six-byte and eight-byte literals build", message);
    split_check("two, six and eight bytes", set);
    ends_check("two, six and eight bytes", set);
    set = new();
    for (int r = 0; r < 16; r++) add_text(set, r, signature(r));
    add_text(set, 16, "xabcdefghij");
    add_text(set, 17, "yabcdefghij");
    message = set.build();
    found = -1;
    count = -2;
    for (int l = 0; l < set.lt_size; l++) begin
      if (lt_len[set.lt_base + l] != 11) continue;
      if (lt_bytes[lt_off[set.lt_base + l]] == "x") found = set.bucket_of(l);
      if (lt_bytes[lt_off[set.lt_base + l]] == "y") count = set.bucket_of(l);
    end
    check(message == "" && found == count, "literals with the same pairs share a bucket",
          $sformatf("buckets %0d and %0d", found, count));
    split_faults();
    text_fire_check();
    short_fire_check();

    // Compare one job against the same bytes split into random jobs
    $display("-- random splits");

    // Draw small rulesets until one is within the limits
    message = "none built";
    for (int attempt = 0; attempt < 200 && message != ""; attempt++) begin
      seed = 7 + attempt;
      void'($urandom(seed));
      set = new();
      for (int r = 0; r < 6; r++) begin
        rule = new(50 + r);
        text = "";
        for (int i = 0; i < 1 + $urandom_range(2); i++) text = {text, pick_letter($urandom_range(2))};
        comp = literal(LIT_EXACT, text);
        rule.add(comp);
        if (r % 4 == 3) begin
          comp = literal(LIT_APPROX, "abca", 0, $urandom_range(5));
          rule.add(comp);
        end else if (r % 2) begin
          text = "";
          for (int i = 0; i < 2 + $urandom_range(1); i++) text = {text, pick_letter($urandom_range(2))};
          comp = literal(LIT_NOCASE, text, $urandom_range(2), 3 + $urandom_range(70));
          comp.class_en = r % 3 == 0;
          comp.class_id = 1;
          rule.add(comp);
        end
        set.add(rule);
      end
      message = set.build();
    end
    check(message == "", "a random ruleset within the limits builds", message);
    ok = 1;
    for (int trial = 0; trial < 20; trial++) begin
      payload = new();
      for (int i = 0; i < 200; i++) begin
        if ($urandom_range(9) == 0) payload.push(8'h2D);
        else payload.push(letter_code[$urandom_range(3)]);
      end
      flow = new();
      whole = ppk_ref_run_job(set, flow, 5000, payload, 1, 0, 0, 1, 32'hFFFF_FFFF, 0);
      flow = new();
      position = 0;
      text = "";
      while (position < 200) begin
        count = 1 + $urandom_range(40);
        if (position + count > 200) count = 200 - position;
        job_bytes = new();
        job_bytes.append(payload, position, count);
        result = ppk_ref_run_job(set, flow, 5000 + position, job_bytes, position == 0, 0, 0, 1, 32'hFFFF_FFFF, 0);
        text = {text, match_list(result)};
        if (result.expected_flags != 0) ok = 0;
        position += count;
      end
      if (text != match_list(whole) || whole.num_matches() == 0) ok = 0;
    end
    check(ok, "twenty payloads give the same matches whole and split");

    // Feed the scoreboard good and bad completions
    $display("-- scoreboard, five failures below are injected");
    set = two_part(30, LIT_EXACT, "ab", LIT_EXACT, "cd", 0, 3);
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("abcd-abxcd-ab"), 1, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_slot_loaded(2, 1);
    sb.sb_job_submitted(0, 9, 64'h100, 2, 1, result);
    job_two = ppk_ref_run_job(set, flow, 13, bytes_of("cd"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_job_submitted(0, 9, 64'h101, 2, 1, job_two);
    sb.sb_job_submitted(0, 9, 64'h102, 2, 1, null);
    got = new();
    got.add_match(result.get_match(0));
    got.add_match(result.get_match(1));
    count = sb.failed;
    sb.sb_job_completed(0, 64'h100, 16'h0000, 2, 2, 13, 0, got);
    check(sb.failed == count && sb.passed > 0, "scoreboard takes a good list");
    got = new();
    got.add_match(job_two.get_match(0));
    sb.sb_job_completed(0, 64'h101, 16'h0000, 1, 1, 2, 0, got);
    got = new();
    sb.sb_job_completed(0, 64'h102, 16'h0001, 0, 0, 0, 0, got);
    check(sb.failed == count, "scoreboard takes a malformed job in order");
    result = ppk_ref_run_job(set, flow, 15, bytes_of("abcd"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_job_submitted(1, 9, 64'h200, 2, 1, result);
    job_two = ppk_ref_run_job(set, flow, 19, bytes_of("abcd"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    sb.sb_job_submitted(1, 9, 64'h201, 2, 1, job_two);
    got = new();
    got.add_match(job_two.get_match(0));
    sb.sb_job_completed(1, 64'h201, 16'h0000, 1, 1, 4, 0, got);
    check(sb.failed == count + 1, "scoreboard flags completion out of order");
    got = new();
    sb.sb_job_completed(1, 64'h200, 16'h0000, 1, 0, 4, 0, got);
    check(sb.failed > count + 1, "scoreboard flags a missing match");
    count = sb.failed;
    sb.sb_job_completed(1, 64'h200, 16'h0000, 1, 0, 4, 0, got);
    check(sb.failed == count + 1, "scoreboard flags a second completion");

    // Report a wrong overlap mismatch count on a retransmission with one changed byte
    result = ppk_ref_run_job(set, flow, 20, bytes_of("bXde"), 0, 0, 2, 1, 32'hFFFF_FFFF, 0);
    check(result.overlap_mismatch == 1 && result.expected_flags == 16'h0018, "model counts one changed byte",
          $sformatf("count %0d flags %h", result.overlap_mismatch, result.expected_flags));
    sb.sb_job_submitted(1, 9, 64'h202, 2, 1, result);
    got = new();
    for (int i = 0; i < result.num_matches(); i++) got.add_match(result.get_match(i));
    count = sb.failed;
    sb.sb_job_completed(1, 64'h202, 16'h0018, result.num_matches(), result.num_matches(), 1, 2, got);
    check(sb.failed == count + 1, "scoreboard flags a wrong overlap mismatch count");

    // Check the prefix rule under a match limit with a tie at the last offset
    set = new();
    for (int r = 0; r < 3; r++) begin
      rule = new(40 + r);
      comp = literal(LIT_EXACT, "b");
      if (r == 1) comp = literal(LIT_EXACT, "ab");
      if (r == 2) comp = literal(LIT_EXACT, "xab");
      rule.add(comp);
      set.add(rule);
    end
    message = set.build();
    flow = new();
    result = ppk_ref_run_job(set, flow, 0, bytes_of("b-xab"), 1, 0, 3, 1, 32'hFFFF_FFFF, 0);
    check(match_list(result) == "40@0 40@4 41@4 42@4 ", "three rules end together", match_list(result));
    result.capacity = 3;
    sb.sb_slot_loaded(3, 1);
    sb.sb_job_submitted(2, 10, 64'h300, 3, 1, result);
    got = new();
    got.add_match(result.get_match(0));
    got.add_match(result.get_match(3));
    got.add_match(result.get_match(1));
    count = sb.failed;
    sb.sb_job_completed(2, 64'h300, 16'h0100, 4, 3, 5, 0, got);
    check(sb.failed == count, "scoreboard takes any tied match at the limit");

    // Check the slot rule with a context still holding the old epoch
    sb.sb_slot_loaded(3, 2);
    check(sb.failed == count + 1, "scoreboard flags a slot rewritten under a saved context");
    sb.sb_flow_dropped(10);
    sb.sb_flow_dropped(9);
    count = sb.failed;
    sb.sb_slot_loaded(3, 3);
    check(sb.failed == count, "scoreboard takes a reload after the flow is dropped");
    sb.sb_report();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
