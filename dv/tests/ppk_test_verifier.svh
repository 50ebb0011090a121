// Verifier index, read queues and bank placement

  // .php ruleset

  string php_short [8] = '{".php", "x.php", "up.php", "sh.php", "c99.php", "r57.php", "wso.php", "cmd.php"};
  string php_uri [3] = '{"/admin/index.php", "/wp-admin/index.php", "/phpmyadmin/index.php"};

  // Path n of 9 to 40 bytes, distinct from every other path in its last eight bytes
  function automatic string php_path(input int n);
    string path;
    int length;
    path = "/wp-content/plugins/upload/shell/admin/cache/tmp/";
    length = 9 + n % 32;
    return {path.substr(path.len() - (length - 8), path.len() - 1), $sformatf("-%03d.php", n)};
  endfunction

  function automatic ppk_ruleset php_set(input bit with_short, input bit with_uri, input bit [31:0] key);
    ppk_ruleset rs;
    rs = new(key);
    for (int n = 0; n < 256; n++) tb_rule1(rs, n, LIT_EXACT, php_path(n));
    if (with_short) for (int i = 0; i < 8; i++) tb_rule1(rs, 300 + i, LIT_EXACT, php_short[i]);
    if (with_uri) for (int i = 0; i < 3; i++) tb_rule1(rs, 320 + i, LIT_EXACT, php_uri[i]);
    return rs;
  endfunction

  // Payload of back-to-back literals of the set, near misses and a little filler
  function automatic void php_payload(input int length, input bit with_short, input bit with_uri);
    string token;
    string miss;
    int cut;
    tb_payload_len = 0;
    while (tb_payload_len < length) begin
      case ($urandom_range(7, 0))
        0, 1, 2: token = php_path($urandom_range(255, 0));
        3: token = with_short ? php_short[$urandom_range(7, 0)] : php_path($urandom_range(255, 0));
        4: token = with_uri ? php_uri[$urandom_range(2, 0)] : php_path($urandom_range(255, 0));
        5: begin
          miss = php_path($urandom_range(255, 0));
          cut = $urandom_range(miss.len() - 1, 0);
          miss[cut] = (miss[cut] == "q") ? "r" : "q";
          token = miss;
        end
        6: token = ($urandom_range(1, 0) == 0) ? ".phq" : "index.ph";
        default: token = ($urandom_range(1, 0) == 0) ? "?id=1&" : " ";
      endcase
      for (int i = 0; i < token.len() && tb_payload_len < length; i++) begin
        tb_payload[tb_payload_len] = token[i];
        tb_payload_len++;
      end
    end
  endfunction

  // Jobs of payload dense with the set on the flows of one slot, flows continued across jobs
  task automatic php_jobs(input int slot, input int first_flow, input int jobs, input bit with_short,
                          input bit with_uri);
    for (int i = 0; i < jobs; i++) begin
      php_payload($urandom_range(1200, 200), with_short, with_uri);
      submit_next(i % 2, first_flow + i % 4, slot, i < 4, 256);
    end
  endtask

  task automatic test_php_ruleset();
    ppk_ruleset whole;
    ppk_ruleset names;
    ppk_ruleset uris;
    string message;
    string limit;
    int jobs = 24;
    tb_cycle_limit = 4000000;
    tb_memory_stress();
    tb_init(2, 5);

    // The eight names share their last four bytes (S2 of 4) and the three URIs their last
    // eight (3 on one fingerprint), so the whole set counts 7 literals examined at a
    // position ending in "ndex.php".
    tb_note("building the whole .php ruleset: 256 paths, 8 short names and 3 URIs");
    whole = php_set(1, 1, 32'h0B4B_0001);
    message = tb_build(whole, "whole .php ruleset");
    limit = "literals examined at one position: 7 above 6";
    if (message != limit)
      tb_error($sformatf("whole .php ruleset: builder said \"%s\", the specification's count gives \"%s\"",
                         message, limit));

    tb_note("slot 0: 256 paths and the 8 short names");
    names = php_set(1, 0, 32'h0B4B_0002);
    tb_load(0, names);
    tb_note($sformatf("slot 0: %0d literal lines, %0d rule lines, key 0x%08h", names.lit_lines(),
                      names.rule_lines(), names.key_used()));
    tb_note("slot 1: 256 paths and the 3 URIs");
    uris = php_set(0, 1, 32'h0B4B_0003);
    tb_load(1, uris);
    tb_note($sformatf("slot 1: %0d literal lines, %0d rule lines, key 0x%08h", uris.lit_lines(),
                      uris.rule_lines(), uris.key_used()));

    if (tb_slot_state[0] != SLOT_ACTIVE || tb_slot_state[1] != SLOT_ACTIVE) begin
      tb_error(".php ruleset: no jobs run, because a slot did not load");
      return;
    end
    tb_note($sformatf("%0d jobs on each slot, both slots at once", jobs));
    fork
      php_jobs(0, 1300, jobs, 1, 0);
      php_jobs(1, 1310, jobs, 0, 1);
    join
    tb_drain(3000000, ".php jobs");
  endtask

  // Approximate literal and one-byte literal at one end position

  task automatic test_approx_one_byte();
    ppk_ruleset rs;
    ppk_ruleset wide;
    string message;
    string text;
    int jobs = 40;
    tb_cycle_limit = 2000000;
    tb_memory_stress();
    tb_init(2, 5);

    // Every approximate literal co-matches every one-byte literal. With 7 and 5 records the
    // pair takes at least 4 + 3 rule words at one position, while its 12 events stay
    // within their limit, so only the co-match makes the builder refuse it.
    tb_note("builder: approximate abcd with 7 records and one-byte x with 5");
    wide = new(32'hA4A4_0001);
    for (int r = 0; r < 7; r++) tb_rule1(wide, r, LIT_APPROX, "abcd");
    for (int r = 0; r < 5; r++) tb_rule1(wide, 20 + r, LIT_EXACT, "x");
    message = tb_build(wide, "abcd with 7 records and x with 5");
    if (message.len() < 38 || message.substr(0, 37) != "rule store words read at one position:")
      tb_error($sformatf("abcd with 7 records and x with 5: builder said \"%s\", expected the rule store words limit",
                         message));

    tb_note("abcd approximate and x exact, 3 rules each");
    rs = new(32'hA4A4_0002);
    for (int r = 0; r < 3; r++) tb_rule1(rs, r, LIT_APPROX, "abcd");
    for (int r = 0; r < 3; r++) tb_rule1(rs, 10 + r, LIT_EXACT, "x");
    tb_load(0, rs);
    if (tb_slot_state[0] != SLOT_ACTIVE) begin
      tb_error("abcx: no jobs run, because the slot did not load");
      return;
    end

    tb_note($sformatf("%0d jobs of abcx repeated, with insertions and near misses", jobs));
    for (int i = 0; i < jobs; i++) begin
      text = "";
      while (text.len() < 40 + 12 * (i % 16))
        case ($urandom_range(5, 0))
          0, 1, 2: text = {text, "abcx"};
          3: text = {text, "abcdx"};
          4: text = {text, "abxd"};
          default: text = {text, "ax"};
        endcase
      tb_set_payload(text);
      submit_next(i % 2, 1400 + i % 6, 0, i < 6, 256);
      if (i < 6) expect_clean_match($sformatf("abcx job %0d", i));
    end
    tb_drain(1000000, "abcx jobs");
    check_clean_matches();
  endtask

  // Slot change with slot B's index shares on slot A's word columns

  function automatic string change_literal(input int slot_side, input int n);
    return $sformatf("%s%02d", slot_side ? "Bravo+" : "Alpha-", n);
  endfunction

  function automatic ppk_ruleset change_set(input int slot_side);
    ppk_ruleset rs;
    rs = new(slot_side ? 32'h5C0B_0002 : 32'h5C0A_0001);
    for (int n = 0; n < 6; n++) tb_rule1(rs, 10 * slot_side + n, LIT_EXACT, change_literal(slot_side, n));
    return rs;
  endfunction

  int change_target [2];

  int change_base_b;

  // Pick a word of slot A and an index row of slot B, and the base of slot B in
  // change_base_b that puts both on one bank; returns the bank, or -1 when no pair works
  function automatic int change_bases(input ppk_ruleset set_a, input ppk_ruleset set_b, input int base_a);
    int word_column [6];
    int row_column [6];
    int residue;
    int base_b;
    for (int n = 0; n < 6; n++) begin
      word_column[n] = -1;
      row_column[n] = -1;
      if (tb_find_entry(set_a, tb_bytes_of(change_literal(0, n))))
        word_column[n] = tb_entry_word_column(found_entry);
      if (tb_find_entry(set_b, tb_bytes_of(change_literal(1, n))))
        row_column[n] = tb_index_word(set_b, found_class, found_row) % REGION_COLUMNS;
      tb_note($sformatf("slot change: %s word column %0d, %s index column %0d", change_literal(0, n),
                        word_column[n], change_literal(1, n), row_column[n]));
    end
    for (int i = 0; i < 6; i++)
      for (int j = 0; j < 6; j++) begin
        if (word_column[i] < 0 || row_column[j] < 0) continue;
        residue = (base_a + word_column[i] - row_column[j] + 2 * REGION_COLUMNS) % REGION_COLUMNS;
        if (residue == 0) continue;
        base_b = base_a + set_a.lit_words();
        base_b += (residue - base_b % REGION_COLUMNS + REGION_COLUMNS) % REGION_COLUMNS;
        change_target[0] = i;
        change_target[1] = j;
        change_base_b = base_b;
        return (base_a + word_column[i]) % REGION_COLUMNS;
      end
    return -1;
  endfunction

  // Filler that holds no byte pair of either set's literals
  function automatic void change_filler(input int length);
    tb_random_payload(length, "qrstuvwyz ");
  endfunction

  // One job of a flow on one slot: the rest of the target begun by the flow's previous job,
  // another literal of the set, the slot's target back to back, three sparse matches of the
  // target 9 bytes apart, and the first bytes of the other slot's target. Lanes in the
  // middle of a job keep the shared bank busy while another lane changes slot.
  function automatic void change_payload(input int side, input int length, input int split_in,
                                         input int split_out);
    string own_text;
    string next_text;
    int position;
    own_text = change_literal(side, change_target[side]);
    next_text = change_literal(1 - side, change_target[1 - side]);
    change_filler(length);
    position = 0;
    if (split_in > 0) begin
      tb_plant(own_text.substr(split_in, own_text.len() - 1), 0);
      position = own_text.len() - split_in;
    end
    tb_plant(change_literal(side, $urandom_range(5, 0)), position + 1);
    position += own_text.len() + 2;
    while (position + own_text.len() <= length - 45) begin
      tb_plant(own_text, position);
      position += own_text.len();
    end
    for (int k = 0; k < 3; k++) tb_plant(own_text, length - split_out - 3 - 9 * k - own_text.len());
    if (split_out > 0) tb_plant(next_text.substr(0, split_out - 1), length - split_out);
  endfunction

  task automatic test_slot_change();
    ppk_ruleset sets [2];
    ppk_ruleset rs;
    string message;
    int base [2];
    int bank;
    int side;
    int split;
    int length;
    int split_in [8];
    int rule_words;
    int flows = 8;
    int rounds = 6;
    tb_cycle_limit = 3000000;
    tb_memory_stress();
    tb_init(4, 5);

    for (int s = 0; s < 2; s++) begin
      rs = change_set(s);
      message = tb_build(rs, $sformatf("slot change, set %0d", s));
      if (message != "") begin
        tb_error($sformatf("slot change: builder refused set %0d: %s", s, message));
        return;
      end
      sets[s] = rs;
    end

    // Place slot B so that the index row of its target shares a bank with slot A's word
    base[0] = 5;
    bank = change_bases(sets[0], sets[1], base[0]);
    base[1] = change_base_b;
    if (bank < 0) begin
      tb_error("slot change: no word of slot A and index row of slot B can share a bank");
      return;
    end
    tb_note($sformatf("slot change: slot A at literal word %0d, slot B at %0d, %s word and %s index row in bank %0d",
                      base[0], base[1], change_literal(0, change_target[0]), change_literal(1, change_target[1]),
                      bank));
    rs = sets[1];
    if ((tb_share_columns(rs) >> ((bank - base[1] % REGION_COLUMNS + REGION_COLUMNS) % REGION_COLUMNS)) % 2 == 0)
      tb_error("slot change: the chosen bank is not on slot B's index columns");
    rs = sets[0];
    rule_words = rs.rule_words();
    tb_load_regions(0, rs, base[0], rs.lit_words(), 3, rule_words, LOAD_OK, 1);
    rs = sets[1];
    tb_load_regions(1, rs, base[1], rs.lit_words(), 3 + rule_words + 81, rs.rule_words(), LOAD_OK, 1);
    if (tb_slot_state[0] != SLOT_ACTIVE || tb_slot_state[1] != SLOT_ACTIVE) begin
      tb_error("slot change: no jobs run, because a slot did not load");
      return;
    end

    // Each flow alternates between the slots, so consecutive jobs change slot on every lane
    tb_note($sformatf("slot change: %0d flows of %0d jobs alternating between the slots", flows, rounds));
    for (int f = 0; f < flows; f++) split_in[f] = 0;
    for (int round = 0; round < rounds; round++)
      for (int f = 0; f < flows; f++) begin
        side = (round + f) % 2;
        split = (round == rounds - 1) ? 0 : 1 + (round * flows + f) % 7;
        length = $urandom_range(240, 96);
        change_payload(side, length, split_in[f], split);
        split_in[f] = split;
        submit_next(f % 4, 1500 + f, side, round == 0, 64);
      end
    tb_drain(2000000, "slot change jobs");
  endtask
