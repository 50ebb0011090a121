// Lane floor, one ruleset limit at a time

  localparam int FLOOR_BYTES = 1000;
  localparam int FLOOR_JOBS_PER_LANE = 2;
  localparam int FLOOR_AIMED_BANK = 40;

  real floor_lowest;

  // Pattern p alternates two letters, phase 1 being the second. The letters are
  // chosen so that the linear index hash puts no two pattern ends in one row.
  function automatic byte unsigned floor_letter(input int pattern, input int phase);
    string letters;
    letters = "pkfyclmt";
    return letters[(2 * pattern + phase) % 8];
  endfunction

  // The lane's pattern, n bytes ending in the letter of the phase
  function automatic ppk_bytes floor_pattern(input int lane, input int n, input int phase);
    ppk_bytes bytes;
    bytes = new();
    for (int i = 0; i < n; i++) bytes.push(floor_letter(lane, ((n - 1 - i) % 2 == 0) ? phase : 1 - phase));
    return bytes;
  endfunction

  // A literal of bytes above 0x7F that no floor payload contains, marked at its end
  function automatic ppk_bytes floor_never(input int tag, input int n, input int length);
    ppk_bytes bytes;
    bytes = new();
    while (bytes.size() < length - 3) bytes.push(8'hFD);
    bytes.push(8'h80 | 8'(tag));
    bytes.push(8'h80 | 8'((n >> 7) % 128));
    bytes.push(8'h80 | 8'(n % 128));
    return bytes;
  endfunction

  function automatic ppk_bytes floor_byte(input int value);
    ppk_bytes bytes;
    bytes = new();
    bytes.push(8'(value));
    return bytes;
  endfunction

  // Byte jj from the end of decoy n of target t
  function automatic byte unsigned floor_decoy_byte(input int t, input int n, input int jj);
    case (jj)
      0: return 8'(n % 256);
      1: return 8'((n >> 8) % 256);
      2: return 8'hA0 + 8'(t);
      default: return 8'hC0 + 8'(t);
    endcase
  endfunction

  function automatic ppk_component floor_comp(input ppk_bytes bytes, input int gap_min,
                                              input int gap_max, input ppk_lit_kind_e kind = LIT_EXACT);
    ppk_component comp;
    comp = new(kind, "", gap_min, gap_max);
    comp.bytes = bytes;
    return comp;
  endfunction

  // A rule led by a literal of the given kind, then a literal no payload holds
  function automatic void floor_rule_kind(input ppk_ruleset rs, input int id, input ppk_bytes bytes,
                                          input ppk_lit_kind_e kind);
    ppk_rule rule;
    rule = new(id);
    rule.add(floor_comp(bytes, 0, 0, kind));
    rule.add(floor_comp(floor_never(7, id, 4), 0, 40));
    rs.add(rule);
  endfunction

  function automatic void floor_rule1(input ppk_ruleset rs, input int id, input ppk_bytes bytes);
    ppk_rule rule;
    rule = new(id);
    rule.add(floor_comp(bytes, 0, 0));
    rs.add(rule);
  endfunction

  function automatic void floor_rule2(input ppk_ruleset rs, input int id, input ppk_bytes first,
                                      input ppk_bytes second, input int gap_max);
    ppk_rule rule;
    rule = new(id);
    rule.add(floor_comp(first, 0, 0));
    rule.add(floor_comp(second, 0, gap_max));
    rs.add(rule);
  endfunction

  function automatic bit [31:0] floor_value(input ppk_bytes bytes);
    bit [31:0] value;
    value = 0;
    for (int j = 0; j < 4 && j < bytes.size(); j++) value[8*j+:8] = bytes.get(bytes.size() - 1 - j);
    return value;
  endfunction

  // Candidate stream: every length class fires at every position
  function automatic ppk_ruleset floor_candidates();
    ppk_ruleset rs;
    int lengths [6];
    int id;
    rs = new(32'hF100_0001);
    lengths = '{2, 2, 3, 3, 4, 8};
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int i = 0; i < 6; i++) begin
        floor_rule2(rs, id, floor_pattern(lane, lengths[i], i % 2), floor_never(1, id, 4), 40);
        id++;
      end
    return rs;
  endfunction

  // Row hash of the specification without the key and class terms, which only XOR a
  // constant into every row of a class
  function automatic bit [11:0] floor_row_hash(input bit [31:0] value);
    return value[11:0] ^ value[23:12] ^ {4'd0, value[31:24]} ^ {value[7:0], 4'd0};
  endfunction

  // Index reads: each class fires with a target and four decoys tied to its row under every
  // key, so every lookup reads the target's row and the next. Decoys of 8 bytes keep the
  // target's bytes 5 to 8 from the end, which makes their row difference independent of
  // the key.
  function automatic ppk_ruleset floor_index_reads();
    ppk_ruleset rs;
    ppk_bytes target;
    ppk_bytes decoy;
    bit [31:0] value;
    int lengths [4];
    int length;
    int low;
    int found;
    int id;
    int t;
    rs = new(32'hF200_0001);
    lengths = '{2, 3, 4, 8};
    id = 0;
    t = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++)
        for (int c = 0; c < 4; c++) begin
          length = lengths[c];
          low = (length < 4) ? length : 4;
          target = floor_pattern(lane, length, phase);
          floor_rule2(rs, id, target, floor_byte(8'hF0 + t / 8), 40);
          id++;

          // Decoys differ from the target in its last low bytes only
          found = 0;
          for (int n = 0; n < 65536 && found < 4; n++) begin
            value = 0;
            for (int jj = 0; jj < low; jj++) value[8*jj+:8] = floor_decoy_byte(t, n, jj);
            if (value[7:0] < 8'h80 && value[15:8] < 8'h80) continue;
            if (floor_row_hash(value) != floor_row_hash(floor_value(target))) continue;
            decoy = new();
            for (int i = 0; i < length - low; i++) decoy.push(target.get(i));
            for (int jj = low - 1; jj >= 0; jj--) decoy.push(value[8*jj+:8]);
            floor_rule1(rs, id, decoy);
            id++;
            found++;
          end
          if (found < 4) tb_error($sformatf("lane floor, index rows: only %0d decoys for target %0d", found, t));
          t++;
        end
    return rs;
  endfunction

  // Count the targets of the index case whose lookup reads two rows, from the image
  function automatic int floor_two_row_targets(input ppk_ruleset rs);
    int lengths [4];
    int count;
    bit [63:0] head;
    bit [63:0] previous;
    lengths = '{2, 3, 4, 8};
    count = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++)
        for (int k = 0; k < 4; k++) begin
          if (!tb_find_entry(rs, floor_pattern(lane, lengths[k], phase))) continue;
          head = tb_index_entry(rs, found_class, found_row, 0);
          previous = tb_index_entry(rs, found_class,
                                    (found_row + (1 << tb_class_rows_log2(rs, found_class)) - 1)
                                    % (1 << tb_class_rows_log2(rs, found_class)), 0);
          if (head[0] || previous[0]) count++;
        end
    return count;
  endfunction

  // Rule store words: literals of two, three and four bytes with four records each
  // end at every position, two words each
  function automatic ppk_ruleset floor_rule_words();
    ppk_ruleset rs;
    int id;
    rs = new(32'hF400_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++)
        for (int length = 2; length <= 4; length++)
          for (int r = 0; r < 4; r++) begin
            floor_rule2(rs, id, floor_pattern(lane, length, phase), floor_never(5, id, 4), 40);
            id++;
          end
    return rs;
  endfunction

  // Literals examined: case and nocase literals of two, three and four or eight bytes
  // share the folded tail at every position
  function automatic ppk_ruleset floor_examined();
    ppk_ruleset rs;
    int id;
    rs = new(32'hF600_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++) begin
        floor_rule_kind(rs, id, floor_pattern(lane, 2, phase), LIT_EXACT);
        floor_rule_kind(rs, id + 1, floor_pattern(lane, 2, phase), LIT_NOCASE);
        floor_rule_kind(rs, id + 2, floor_pattern(lane, 3, phase), LIT_EXACT);
        floor_rule_kind(rs, id + 3, floor_pattern(lane, 3, phase), LIT_NOCASE);
        floor_rule_kind(rs, id + 4, floor_pattern(lane, 4, phase), LIT_EXACT);
        floor_rule_kind(rs, id + 5, floor_pattern(lane, 8, phase), LIT_NOCASE);
        id += 6;
      end
    return rs;
  endfunction

  // Verifier items: a prefilter candidate, a one-byte literal and an approximate hit at
  // every position. The approximate literal of four pattern bytes matches at one end
  // exactly and at the other with its last byte deleted.
  function automatic ppk_ruleset floor_items();
    ppk_ruleset rs;
    int id;
    rs = new(32'hF700_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int phase = 0; phase < 2; phase++) begin
        floor_rule_kind(rs, id, floor_pattern(lane, 2, phase), LIT_EXACT);
        floor_rule_kind(rs, id + 1, floor_byte(floor_letter(lane, phase)), LIT_EXACT);
        id += 2;
      end
      floor_rule_kind(rs, id, floor_pattern(lane, 4, 1), LIT_APPROX);
      id++;
    end
    return rs;
  endfunction

  // Literal store words: a literal of 64 pattern bytes and one of 40 bytes that differs
  // in its first byte share a fingerprint, so both are examined at every position. Their
  // 13 granules take four words wherever in a word the first one starts. The second
  // components are 8 bytes long, because the builder bounds the 4- to 7-byte class by
  // every entry of a row, which would add a word.
  function automatic ppk_ruleset floor_lit_words();
    ppk_ruleset rs;
    ppk_bytes twin;
    int id;
    rs = new(32'hF800_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++) begin
        floor_rule2(rs, id, floor_pattern(lane, 64, phase), floor_never(8, id, 8), 40);
        twin = floor_pattern(lane, 40, phase);
        twin.set(0, 8'hE0 + 8'(2 * lane + phase));
        floor_rule2(rs, id + 1, twin, floor_never(8, id + 1, 8), 40);
        id += 2;
      end
    return rs;
  endfunction

  // Aimed word reads: two 32-byte literals per pattern end share their last eight bytes,
  // and the region base puts the column that holds most of their words on the aimed bank
  function automatic ppk_ruleset floor_aimed();
    ppk_ruleset rs;
    ppk_bytes target;
    int id;
    rs = new(32'hF300_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++)
        for (int k = 0; k < 2; k++) begin
          target = new();
          target.push(8'hC0 | 8'(id));
          while (target.size() < 32 - 9) target.push(8'hE5);
          target.append(floor_pattern(lane, 9, phase), 0, 9);
          floor_rule1(rs, id, target);
          id++;
        end
    return rs;
  endfunction

  // Build a ruleset one past a limit and check that the builder names the limit
  function automatic void floor_refuse(input string limit, input ppk_ruleset rs);
    string message;
    message = tb_build(rs, {"lane floor, builder limits, ", limit});
    if (message.len() < limit.len() || message.substr(0, limit.len() - 1) != limit)
      tb_error($sformatf("lane floor, builder limits: %s not refused, builder said \"%s\"", limit, message));
    else
      tb_note($sformatf("lane floor, builder limits: refused, %s", message));
  endfunction

  // Rulesets one past each per-position limit
  function automatic void floor_limits();
    ppk_ruleset rs;
    ppk_bytes twin;
    // Two tied literals of 5 and 6 bytes that never match raise the bound of the 4- to
    // 7-byte class to 2, while no rule word or event limit is reached, because neither
    // is a suffix of the other
    rs = new(32'hF600_0002);
    floor_rule_kind(rs, 0, floor_pattern(0, 2, 0), LIT_EXACT);
    floor_rule_kind(rs, 1, floor_pattern(0, 2, 0), LIT_NOCASE);
    floor_rule_kind(rs, 2, floor_pattern(0, 3, 0), LIT_EXACT);
    floor_rule_kind(rs, 3, floor_pattern(0, 3, 0), LIT_NOCASE);
    floor_rule_kind(rs, 4, floor_pattern(0, 8, 0), LIT_NOCASE);
    for (int k = 1; k <= 2; k++) begin
      twin = new();
      for (int i = 0; i < k; i++) twin.push(8'hE0 + 8'(k + i));
      twin.append(floor_pattern(0, 4, 0), 0, 4);
      floor_rule_kind(rs, 4 + k, twin, LIT_EXACT);
    end
    floor_refuse("literals examined at one position", rs);

    rs = floor_items();
    floor_rule_kind(rs, 900, floor_pattern(0, 5, 0), LIT_APPROX);
    floor_refuse("verifier items at one position", rs);

    rs = new(32'hF900_0001);
    floor_rule_kind(rs, 0, floor_pattern(0, 64, 0), LIT_EXACT);
    for (int k = 1; k < 3; k++) begin
      twin = floor_pattern(0, 64, 0);
      twin.set(0, 8'hE0 + 8'(k));
      floor_rule_kind(rs, k, twin, LIT_EXACT);
    end
    floor_refuse("literal store words read at one position", rs);

    rs = new(32'hF900_0002);
    for (int r = 0; r < 3; r++) begin
      floor_rule_kind(rs, r, floor_pattern(0, 2, 0), LIT_EXACT);
      floor_rule_kind(rs, 10 + r, floor_pattern(0, 2, 0), LIT_NOCASE);
      floor_rule_kind(rs, 20 + r, floor_pattern(0, 3, 0), LIT_EXACT);
      floor_rule_kind(rs, 30 + r, floor_pattern(0, 4, 0), LIT_EXACT);
    end
    floor_refuse("rule store words read at one position", rs);
  endfunction

  // Twelve component events per position, each adding an end to a live entry
  function automatic ppk_ruleset floor_events();
    ppk_ruleset rs;
    int id;
    rs = new(32'hF500_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++)
        for (int r = 0; r < 12; r++) begin
          floor_rule2(rs, id, floor_pattern(lane, (r < 8) ? 2 : 3, phase), floor_never(6, id, 4),
                      (r % 2) ? 2000 : 40);
          id++;
        end
    return rs;
  endfunction

  // Slot, payload and job length of each lane's jobs in a run. The payloads take two entries
  // at least, because Icarus leaves a one-entry array of class handles unresolved, and then
  // no test of the reduced build can load.
  int       floor_slot [LANES];
  ppk_bytes floor_payload [LANES > 1 ? LANES : 2];
  int       floor_job_bytes;
  int       floor_jobs_per_lane;
  bit       floor_scanning;
  longint unsigned floor_total_bytes;
  int       floor_capacity = 16;

  function automatic void floor_report(input string name, input real value, input string target);
    $display("PERF %s: %0.4f bytes per cycle (target %s)", name, value, target);
  endfunction

  // Queue jobs of the lanes' slots and payloads on flows from first_flow, doorbells held
  task automatic floor_queue(input int first_flow, input int job_bytes, input int count);
    ppk_bytes pattern;
    int job;
    tb_hold_doorbell = 1;
    for (int j = 0; j < count; j++) begin
      pattern = floor_payload[j % LANES];
      tb_payload_len = job_bytes;
      for (int i = 0; i < job_bytes; i++) tb_payload[i] = pattern.get(i % pattern.size());
      js_segments = 1;
      tb_submit(j % LANES, 32'(first_flow + j), floor_slot[j % LANES], tb_slot_epoch[floor_slot[j % LANES]], 3,
                32'd0, floor_capacity, job);
      tb_job_defaults();
    end
    tb_hold_doorbell = 0;
  endtask

  // Run the queued jobs of every lane at once and check each lane's rate. Returns the
  // lowest lane rate, and prints the aimed bank's grant share per lane when one is named.
  task automatic floor_run(input string name, input int aimed_bank, input bit against_floor,
                           output real lowest, input bit own_rows = 0);
    longint unsigned total_bytes;
    longint unsigned total_scan;
    longint unsigned busy;
    longint unsigned granted;
    int first_job;
    int count;
    bit distinct;
    real rate;

    // Fill the lanes' table banks with short jobs of the same slots first. The lanes take
    // bank fills of about 320 cycles in turn, so lane 3 would otherwise start some 900
    // cycles after lane 0. Four slots get one job each, so that each lane holds only one
    // of them and later takes only that slot's job.
    distinct = 1;
    for (int lane = 1; lane < LANES; lane++)
      for (int other = 0; other < lane; other++) if (floor_slot[lane] == floor_slot[other]) distinct = 0;
    count = floor_jobs_per_lane * LANES;
    floor_queue(2300, (floor_job_bytes < 64) ? floor_job_bytes : 64, distinct ? LANES : count);
    tb_doorbells();
    tb_drain(2000000, {"lane floor bank fill jobs, ", name});

    // Queue every job before the doorbells, so that every lane scans
    first_job = int'(tb_job_serial % JOBS);
    floor_queue(2400, floor_job_bytes, count);
    perf_counters_clear();
    probe_clear(aimed_bank);
    tb_doorbells();
    floor_scanning = 1;
    tb_drain(2000000, {"lane floor jobs, ", name});
    floor_scanning = 0;
    probe_stop();
    perf_counters_read({"lane floor, ", name});

    // Share the bytes out by scan cycles and divide by the cycles each lane worked
    total_bytes = 0;
    total_scan = 0;
    lowest = 1.0e9;
    for (int j = first_job; j < first_job + count; j++) total_bytes += job_scanned[j % JOBS];
    floor_total_bytes = total_bytes;
    for (int lane = 0; lane < LANES; lane++) total_scan += lane_state_cycles(lane, LS_SCAN);
    for (int lane = 0; lane < LANES; lane++) begin
      busy = lane_state_cycles(lane, LS_SCAN) + lane_state_cycles(lane, LS_REPLAY)
             + lane_state_cycles(lane, LS_END) + lane_state_cycles(lane, LS_VERIFIER)
             + lane_state_cycles(lane, LS_TRACKER);
      if (lane_state_cycles(lane, LS_SCAN) == 0 || total_scan == 0) begin
        tb_error($sformatf("lane floor, %s: lane %0d scanned nothing", name, lane));
        lowest = 0.0;
        continue;
      end
      rate = real'(total_bytes) * real'(lane_state_cycles(lane, LS_SCAN)) / real'(total_scan) / real'(busy);
      if (rate < lowest) lowest = rate;
      floor_report($sformatf("lane floor, %s, lane %0d", name, lane), rate, against_floor ? "at least 0.25" : "none");
      if (against_floor && rate < 0.25)
        tb_error($sformatf("lane floor, %s: lane %0d at %0.4f bytes per cycle, below 0.25", name, lane, rate));
    end
    floor_report($sformatf("lane floor, %s, lowest lane", name), lowest, against_floor ? "at least 0.25" : "none");

    // Grant share of the aimed literal store bank
    if (aimed_bank >= 0) begin
      if (!PROBE_PRESENT)
        tb_error($sformatf("lane floor, %s: the grant share of bank %0d cannot be measured, the testbench has no probe of the store's grants",
                           name, aimed_bank));
      granted = 0;
      for (int lane = 0; lane < LANES; lane++) granted += probe_grants[lane];
      for (int lane = 0; lane < LANES; lane++)
        $display("PERF lane floor, %s, bank %0d grant share of lane %0d: %0.3f of %0d grants in %0d cycles",
                 name, aimed_bank, lane, (granted == 0) ? 0.0 : real'(probe_grants[lane]) / real'(granted),
                 granted, probe_cycles);
      $display("PERF lane floor, %s, bank %0d cycles with more than one lane granted: %0d, with two rows granted: %0d",
               name, aimed_bank, probe_shared, probe_rows_split);
      for (int lane = 0; lane < LANES; lane++) begin
        string line;
        line = "";
        for (int k = 0; k < probe_words[lane]; k++)
          line = {line, $sformatf(" word %0d %0d times", probe_word[lane][k], probe_word_reads[lane][k])};
        $display("PERF lane floor, %s, bank %0d reads of lane %0d:%s", name, aimed_bank, lane, line);
      end

      // Check that each lane read one word of its own there, when the case asks for it
      if (own_rows)
        for (int lane = 0; lane < LANES; lane++) begin
          if (probe_words[lane] != 1)
            tb_error($sformatf("lane floor, %s: lane %0d read %0d words at bank %0d, one expected", name, lane,
                               probe_words[lane], aimed_bank));
          for (int other = 0; other < lane; other++)
            if (probe_words[lane] > 0 && probe_words[other] > 0 && probe_word[lane][0] == probe_word[other][0])
              tb_error($sformatf("lane floor, %s: lanes %0d and %0d both read word %0d at bank %0d", name, other,
                                 lane, probe_word[lane][0], aimed_bank));
        end
      if (!PROBE_STORE_PRESENT)
        tb_error($sformatf("lane floor, %s: the rows granted at bank %0d cannot be checked, the testbench has no probe of the store's ports",
                           name, aimed_bank));
      if (probe_rows_split != 0)
        tb_error($sformatf("lane floor, %s: bank %0d granted reads of two rows in one cycle in %0d cycles", name,
                           aimed_bank, probe_rows_split));
    end
  endtask

  // Fail a case whose slots did not all become ACTIVE, and free those that did
  task automatic floor_loaded(input int first_slot, input int slots, input string name, output bit loaded);
    loaded = 1;
    for (int s = first_slot; s < first_slot + slots; s++)
      if (tb_slot_state[s] != SLOT_ACTIVE) loaded = 0;
    if (loaded) return;
    tb_error($sformatf("lane floor, %s: no jobs run, because a slot did not load", name));
    for (int s = first_slot; s < first_slot + slots; s++)
      if (tb_slot_state[s] == SLOT_ACTIVE) begin
        tb_retire(s);
        tb_wait_slot(s, SLOT_FREE, 50000, {"lane floor slot free after ", name});
      end
  endtask

  // Load a case into a slot and run two jobs per lane of 1,000 bytes on it. With one
  // payload every lane scans lane 0's pattern.
  task automatic floor_case(input string name, input int slot, input ppk_ruleset rs, input bit one_payload = 0);
    string message;
    bit loaded;
    real lowest;
    message = tb_build(rs, {"lane floor, ", name});
    if (message != "") begin
      tb_error($sformatf("lane floor, %s: image builder refused the ruleset: %s", name, message));
      return;
    end
    tb_load(slot, rs);
    tb_note($sformatf("lane floor, %s: %0d rules, %0d literal words, %0d rule words, key 0x%08h", name,
                      rs.num_rules(), rs.lit_words(), rs.rule_words(), rs.key_used()));
    floor_loaded(slot, 1, name, loaded);
    if (!loaded) return;
    for (int lane = 0; lane < LANES; lane++) begin
      floor_slot[lane] = slot;
      floor_payload[lane] = floor_pattern(one_payload ? 0 : lane, 2, 1);
    end
    floor_job_bytes = FLOOR_BYTES;
    floor_jobs_per_lane = FLOOR_JOBS_PER_LANE;
    floor_run(name, -1, 1, lowest);
    if (lowest < floor_lowest) floor_lowest = lowest;
    tb_retire(slot);
    tb_wait_slot(slot, SLOT_FREE, 50000, {"lane floor slot free after ", name});
  endtask

  // Aimed word reads: the base puts the column of most aimed words on the aimed bank
  task automatic floor_case_aimed(input int slot);
    ppk_ruleset rs;
    bit loaded;
    string message;
    int column_count [REGION_COLUMNS];
    int best;
    int base;
    int on_bank;
    ppk_bytes target;
    real lowest;
    rs = floor_aimed();
    message = tb_build(rs, "lane floor, aimed word reads");
    if (message != "") begin
      tb_error($sformatf("lane floor, aimed word reads: image builder refused the ruleset: %s", message));
      return;
    end
    for (int k = 0; k < REGION_COLUMNS; k++) column_count[k] = 0;
    for (int id = 0; id < 4 * LANES; id++) begin
      target = new();
      target.push(8'hC0 | 8'(id));
      while (target.size() < 32 - 9) target.push(8'hE5);
      target.append(floor_pattern(id / 4, 9, (id / 2) % 2), 0, 9);
      if (tb_find_entry(rs, target)) column_count[tb_entry_word_column(found_entry)]++;
      else tb_error($sformatf("lane floor, aimed word reads: literal %0d has no index entry", id));
    end
    best = 0;
    for (int k = 0; k < REGION_COLUMNS; k++) if (column_count[k] > column_count[best]) best = k;
    on_bank = column_count[best];
    base = floor_base_on(tb_find_region(slot, 1, rs.lit_words() + 128), best, FLOOR_AIMED_BANK);
    tb_note($sformatf("lane floor, aimed word reads: %0d of %0d aimed literals start in column %0d, region at word %0d, bank %0d",
                      on_bank, 4 * LANES, best, base, (base + best) % REGION_COLUMNS));
    tb_load_regions(slot, rs, base, rs.lit_words(), tb_find_region(slot, 0, rs.rule_words() + 64) + 9,
                    rs.rule_words(), LOAD_OK, 1);
    floor_loaded(slot, 1, "aimed word reads", loaded);
    if (!loaded) return;
    for (int lane = 0; lane < LANES; lane++) begin
      floor_slot[lane] = slot;
      floor_payload[lane] = floor_pattern(lane, 2, 1);
    end
    floor_job_bytes = FLOOR_BYTES;
    floor_jobs_per_lane = FLOOR_JOBS_PER_LANE;
    floor_run("aimed word reads", FLOOR_AIMED_BANK, 1, lowest);
    if (lowest < floor_lowest) floor_lowest = lowest;
    tb_retire(slot);
    tb_wait_slot(slot, SLOT_FREE, 50000, "lane floor slot free after aimed word reads");
  endtask

  // Lowest base at or above a word that puts a region column on a bank
  function automatic int floor_base_on(input int at_least, input int column, input int bank);
    int base;
    base = at_least + (bank - (at_least + column) % REGION_COLUMNS + 2 * REGION_COLUMNS) % REGION_COLUMNS;
    if (base % REGION_COLUMNS == 0)
      tb_note($sformatf("lane floor: region base %0d is a multiple of 64, because column %0d must land on bank %0d",
                        base, column, bank));
    return base;
  endfunction

  // One-letter literal of nine bytes with one record, for a lane aimed at a bank
  function automatic ppk_ruleset floor_letter_set(input byte unsigned letter, input int id);
    ppk_ruleset rs;
    ppk_bytes bytes;
    rs = new(32'hFA00_0001 + 32'(id));
    bytes = new();
    for (int i = 0; i < 9; i++) bytes.push(letter);
    floor_rule_kind(rs, id, bytes, LIT_EXACT);
    return rs;
  endfunction

  function automatic ppk_bytes floor_letter_payload(input byte unsigned letter);
    ppk_bytes bytes;
    bytes = new();
    bytes.push(letter);
    return bytes;
  endfunction

  // Load four one-letter rulesets into slots first_slot to first_slot+3, each with its
  // literal's word on literal bank bank and its record on rule bank bank
  task automatic floor_load_aimed(input int first_slot, input int bank, input string letters, input string name,
                                  output bit loaded);
    ppk_ruleset rs;
    string message;
    int word_column;
    int record_column;
    int lit_base;
    int rule_base;
    int lit_next;
    int rule_next;
    lit_next = 0;
    rule_next = 0;
    loaded = 0;
    for (int s = 0; s < LANES; s++) begin
      rs = floor_letter_set(letters[s], 700 + s);
      message = tb_build(rs, {"lane floor, ", name});
      if (message != "") begin
        tb_error($sformatf("lane floor, %s: image builder refused slot %0d: %s", name, first_slot + s, message));
        floor_retire(first_slot, s, name);
        return;
      end
      if (!tb_find_entry(rs, floor_letter_set_bytes(letters[s]))) begin
        tb_error($sformatf("lane floor, %s: no index entry for the literal of slot %0d", name, first_slot + s));
        floor_retire(first_slot, s, name);
        return;
      end
      word_column = tb_entry_word_column(found_entry);
      record_column = tb_entry_record_column(found_entry);
      lit_base = floor_base_on(lit_next, word_column, bank);
      rule_base = floor_base_on(rule_next, record_column, bank);
      tb_load_regions(first_slot + s, rs, lit_base, rs.lit_words(), rule_base, rs.rule_words(), LOAD_OK, 1);
      tb_note($sformatf("lane floor, %s: slot %0d at literal word %0d and rule word %0d, word column %0d, record column %0d",
                        name, first_slot + s, lit_base, rule_base, word_column, record_column));
      lit_next = lit_base + rs.lit_words() + 1;
      rule_next = rule_base + rs.rule_words() + 1;
      floor_slot[s] = first_slot + s;
      floor_payload[s] = floor_letter_payload(letters[s]);
    end
    floor_loaded(first_slot, LANES, name, loaded);
  endtask

  function automatic ppk_bytes floor_letter_set_bytes(input byte unsigned letter);
    ppk_bytes bytes;
    bytes = new();
    for (int i = 0; i < 9; i++) bytes.push(letter);
    return bytes;
  endfunction

  task automatic floor_retire(input int first_slot, input int slots, input string name);
    for (int s = first_slot; s < first_slot + slots; s++) tb_retire(s);
    for (int s = first_slot; s < first_slot + slots; s++)
      tb_wait_slot(s, SLOT_FREE, 50000, {"lane floor slot free after ", name});
  endtask

  // Four lanes on one bank: four payloads, each its worst position repeated for a whole job
  task automatic floor_case_one_bank();
    string name;
    bit loaded;
    real lowest;
    name = "four lanes aimed at one bank";
    floor_load_aimed(0, FLOOR_AIMED_BANK, "qwjv", name, loaded);
    if (!loaded) return;
    floor_job_bytes = FLOOR_BYTES * FLOOR_JOBS_PER_LANE;
    floor_jobs_per_lane = 1;
    floor_run(name, FLOOR_AIMED_BANK, 1, lowest, 1);
    if (lowest < floor_lowest) floor_lowest = lowest;
    floor_retire(0, LANES, name);
  endtask

  // The same ruleset in four slots whose literal and rule bases are equal mod 64, one
  // slot per lane, every lane on one payload. The grant share is probed at the bank of
  // the given literal's word, or of its index row for a literal of three bytes or fewer.
  task automatic floor_case_four_slots(input string name, input ppk_ruleset rs, input ppk_bytes payload,
                                       input ppk_bytes probed);
    string message;
    bit loaded;
    real lowest;
    int lit_base;
    int rule_base;
    int bank;
    message = tb_build(rs, {"lane floor, ", name});
    if (message != "") begin
      tb_error($sformatf("lane floor, %s: image builder refused the ruleset: %s", name, message));
      return;
    end
    bank = -1;
    if (!tb_find_entry(rs, probed))
      tb_error($sformatf("lane floor, %s: no index entry for the probed literal", name));
    else if (probed.size() >= 4)
      bank = (5 + tb_entry_word_column(found_entry)) % REGION_COLUMNS;
    else
      bank = (5 + tb_index_word(rs, found_class, found_row)) % REGION_COLUMNS;
    for (int s = 0; s < LANES; s++) begin
      lit_base = 5 + 1024 * s;
      rule_base = 7 + 4096 * s;
      tb_load_regions(s, rs, lit_base, rs.lit_words(), rule_base, rs.rule_words(), LOAD_OK, 1);
      floor_slot[s] = s;
      floor_payload[s] = payload;
    end
    tb_note($sformatf("lane floor, %s: slots 0 to 3 at literal words 5 + 1,024 s and rule words 7 + 4,096 s, %0d literal and %0d rule words",
                      name, rs.lit_words(), rs.rule_words()));
    floor_loaded(0, LANES, name, loaded);
    if (!loaded) return;
    floor_job_bytes = FLOOR_BYTES * FLOOR_JOBS_PER_LANE;
    floor_jobs_per_lane = 1;
    floor_run(name, bank, 1, lowest, 1);
    if (lowest < floor_lowest) floor_lowest = lowest;
    floor_retire(0, LANES, name);
  endtask

  function automatic ppk_ruleset floor_rotations();
    ppk_ruleset rs;
    rs = new(32'hFB00_0001);
    floor_rule_kind(rs, 0, tb_bytes_of("abc"), LIT_EXACT);
    floor_rule_kind(rs, 1, tb_bytes_of("bca"), LIT_EXACT);
    floor_rule_kind(rs, 2, tb_bytes_of("cab"), LIT_EXACT);
    return rs;
  endfunction

  function automatic ppk_ruleset floor_all_z();
    ppk_ruleset rs;
    string texts [6];
    rs = new(32'hFC00_0001);
    texts = '{"z", "zz", "zzz", "zzzz", "zzzzz", "zzzzzzzz"};
    for (int i = 0; i < 6; i++) floor_rule_kind(rs, i, tb_bytes_of(texts[i]), LIT_EXACT);
    return rs;
  endfunction

  // Print each lane's waits for payload, context and table bank per job, which the
  // rate leaves out, and its rate with them counted
  function automatic void floor_start_waits(input string name);
    longint unsigned total_scan;
    longint unsigned waits;
    longint unsigned busy;
    real bytes;
    total_scan = 0;
    for (int lane = 0; lane < LANES; lane++) total_scan += lane_state_cycles(lane, LS_SCAN);
    if (total_scan == 0) return;
    for (int lane = 0; lane < LANES; lane++) begin
      waits = lane_state_cycles(lane, LS_PAYLOAD) + lane_state_cycles(lane, LS_CONTEXT)
              + lane_state_cycles(lane, LS_BANK);
      busy = waits + lane_state_cycles(lane, LS_SCAN) + lane_state_cycles(lane, LS_REPLAY)
             + lane_state_cycles(lane, LS_END) + lane_state_cycles(lane, LS_VERIFIER)
             + lane_state_cycles(lane, LS_TRACKER);
      bytes = real'(floor_total_bytes) * real'(lane_state_cycles(lane, LS_SCAN)) / real'(total_scan);
      $display("PERF lane floor, %s, lane %0d with its payload, context and bank waits: %0.3f bytes per cycle, %0.1f cycles of waits per job",
               name, lane, bytes / real'(busy), real'(waits) * real'(floor_job_bytes) / bytes);
    end
  endfunction

  // 64-byte jobs alternating between two slots whose columns overlap: slot B's index row
  // of its literal on slot A's word column, both on the aimed bank
  task automatic floor_case_alternating();
    string name;
    ppk_ruleset rs;
    string message;
    int first_words;
    bit loaded;
    int lit_base [2];
    int rule_base;
    real lowest;
    name = "64-byte jobs alternating two overlapping slots";
    first_words = 0;
    for (int s = 0; s < 2; s++) begin
      rs = floor_letter_set((s == 0) ? "q" : "w", 720 + s);
      message = tb_build(rs, {"lane floor, ", name});
      if (message != "") begin
        tb_error($sformatf("lane floor, %s: image builder refused slot %0d: %s", name, s, message));
        floor_retire(0, s, name);
        return;
      end
      if (!tb_find_entry(rs, floor_letter_set_bytes((s == 0) ? "q" : "w"))) begin
        tb_error($sformatf("lane floor, %s: no index entry for the literal of slot %0d", name, s));
        floor_retire(0, s, name);
        return;
      end
      lit_base[s] = floor_base_on((s == 0) ? 0 : lit_base[0] + first_words + 1,
                                  (s == 0) ? tb_entry_word_column(found_entry)
                                           : tb_index_word(rs, found_class, found_row) % REGION_COLUMNS,
                                  FLOOR_AIMED_BANK);
      first_words = rs.lit_words();
      rule_base = 11 + 2048 * s;
      tb_load_regions(s, rs, lit_base[s], rs.lit_words(), rule_base, rs.rule_words(), LOAD_OK, 1);
    end
    tb_note($sformatf("lane floor, %s: slot A at literal word %0d, slot B at %0d, both on bank %0d", name, lit_base[0],
                      lit_base[1], FLOOR_AIMED_BANK));
    floor_loaded(0, 2, name, loaded);
    if (!loaded) return;
    for (int lane = 0; lane < LANES; lane++) begin
      floor_slot[lane] = lane % 2;
      floor_payload[lane] = floor_letter_payload((lane % 2 == 0) ? "q" : "w");
    end
    floor_job_bytes = 64;
    floor_jobs_per_lane = 16;
    floor_run(name, FLOOR_AIMED_BANK, 1, lowest);
    if (lowest < floor_lowest) floor_lowest = lowest;
    floor_report($sformatf("lane floor, %s, loss against 0.25", name), (lowest < 0.25) ? 0.25 - lowest : 0.0, "none");
    floor_start_waits(name);
    floor_retire(0, 2, name);
  endtask

  // Six one-component rules, z to zzzzzz, so that every byte of an all-z payload ends six
  // rule matches
  function automatic ppk_ruleset floor_z_matches();
    ppk_ruleset rs;
    string texts [6];
    rs = new(32'hFE00_0001);
    texts = '{"z", "zz", "zzz", "zzzz", "zzzzz", "zzzzzz"};
    for (int i = 0; i < 6; i++) floor_rule1(rs, i, tb_bytes_of(texts[i]));
    return rs;
  endfunction

  localparam int FLOOR_MATCH_BYTES = 1200;

  // Six rule matches at every byte: one job of 1,200 bytes per lane. Each lane has a slot of
  // its own, 16 banks from the next, so that no lane waits on another's bank. With one job a
  // lane, each lane's bytes are its job's, and the rate is taken exactly as the
  // specification counts it. At a result capacity of 0 no record is written and the floor
  // applies. With every match written, the four lanes share the manager port's four records
  // a cycle, and the rate is only reported.
  task automatic floor_case_matches();
    string name;
    string message;
    ppk_ruleset rs;
    bit loaded;
    real lowest;
    name = "six rule matches at every byte";
    rs = floor_z_matches();
    message = tb_build(rs, {"lane floor, ", name});
    if (message != "") begin
      tb_error($sformatf("lane floor, %s: image builder refused the ruleset: %s", name, message));
      return;
    end
    for (int s = 0; s < LANES; s++) begin
      tb_load_regions(s, rs, 5 + 1040 * s, rs.lit_words(), 7 + 4112 * s, rs.rule_words(), LOAD_OK, 1);
      floor_slot[s] = s;
      floor_payload[s] = tb_bytes_of("z");
    end
    tb_note($sformatf("lane floor, %s: slots 0 to 3 at literal words 5 + 1,040 s and rule words 7 + 4,112 s, %0d literal and %0d rule words",
                      name, rs.lit_words(), rs.rule_words()));
    floor_loaded(0, LANES, name, loaded);
    if (!loaded) return;
    floor_job_bytes = FLOOR_MATCH_BYTES;
    floor_jobs_per_lane = 1;
    floor_match_run({name, ", capacity 0"}, 0, lowest);
    if (lowest < floor_lowest) floor_lowest = lowest;
    floor_match_run({name, ", every match written"}, 8192, lowest);
    floor_capacity = 16;
    floor_retire(0, LANES, name);
  endtask

  // Run one job a lane at the given capacity, check its counts and divide each lane's bytes
  // by its counted cycles. Only the run that writes nothing is held to the floor.
  task automatic floor_match_run(input string name, input int capacity, output real lowest);
    real rate;
    longint unsigned busy;
    int job;
    int found;
    int written;
    floor_capacity = capacity;
    floor_run(name, -1, 0, lowest);
    found = 6 * FLOOR_MATCH_BYTES - 15;
    written = (capacity < found) ? capacity : found;
    for (int k = 0; k < LANES; k++) begin
      job = int'((tb_job_serial - LANES + k) % JOBS);
      if (job_scanned[job] != FLOOR_MATCH_BYTES || job_match_count[job] != found || job_written[job] != written)
        tb_error($sformatf("lane floor, %s: job %0d scanned %0d bytes, found %0d matches and wrote %0d, expected %0d, %0d and %0d",
                           name, k, job_scanned[job], job_match_count[job], job_written[job], FLOOR_MATCH_BYTES,
                           found, written));
    end
    lowest = 1.0e9;
    for (int lane = 0; lane < LANES; lane++) begin
      busy = lane_state_cycles(lane, LS_SCAN) + lane_state_cycles(lane, LS_REPLAY)
             + lane_state_cycles(lane, LS_END) + lane_state_cycles(lane, LS_VERIFIER)
             + lane_state_cycles(lane, LS_TRACKER);
      if (lane_state_cycles(lane, LS_SCAN) == 0 || busy == 0) begin
        tb_error($sformatf("lane floor, %s: lane %0d scanned nothing, so the jobs were not one a lane", name, lane));
        lowest = 0.0;
        continue;
      end
      rate = real'(FLOOR_MATCH_BYTES) / real'(busy);
      if (rate < lowest) lowest = rate;
      $display("PERF lane floor, %s, lane %0d: %0.4f bytes per cycle, %0d counted cycles, %0d held by the tracker (target %s)",
               name, lane, rate, busy, lane_state_cycles(lane, LS_TRACKER),
               (capacity == 0) ? "at least 0.25" : "none, records written");
      if (capacity == 0 && rate < 0.25)
        tb_error($sformatf("lane floor, %s: lane %0d at %0.4f bytes per cycle, below 0.25", name, lane, rate));
    end
    $display("PERF lane floor, %s, result beats written: %0d", name, chan_count[5]);
    floor_report($sformatf("lane floor, %s, lowest lane by its own bytes", name), lowest,
                 (capacity == 0) ? "at least 0.25" : "none, records written");
  endtask

  // Every lane on payload that drives one limit to its bound
  task automatic test_perf_floor();
    ppk_ruleset index_set;
    int two_rows;
    tb_cycle_limit = 8000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.commit_on_b = 0;
    tb_init(4, 6);
    floor_lowest = 1.0e9;
    tb_note("lane floor: builder limits");
    floor_limits();
    floor_case("candidate stream", 0, floor_candidates());
    index_set = floor_index_reads();
    floor_case("index rows", 1, index_set);
    two_rows = (index_set.image_size() > 0) ? floor_two_row_targets(index_set) : 0;
    tb_note($sformatf("lane floor, index rows: %0d of %0d targets read their row and the next", two_rows, 8 * LANES));
    if (two_rows != 8 * LANES)
      tb_error($sformatf("lane floor, index rows: only %0d of %0d targets read two rows", two_rows, 8 * LANES));
    floor_case("literals examined", 2, floor_examined());
    floor_case("verifier items", 3, floor_items());
    floor_case("literal store words", 4, floor_lit_words());
    floor_case("rule store words", 5, floor_rule_words());
    floor_case("component events", 6, floor_events());
    floor_case("rule store words, one payload on four lanes", 5, floor_rule_words(), 1);
    floor_case_aimed(7);
    floor_case_one_bank();
    floor_case_four_slots("abc, bca and cab in four slots", floor_rotations(), tb_bytes_of("abc"), tb_bytes_of("abc"));
    floor_case_four_slots("all-z payload in four slots", floor_all_z(), tb_bytes_of("z"), tb_bytes_of("zzzzzzzz"));
    floor_case_alternating();
    floor_case_matches();
    floor_report("lane floor, lowest lane of every case", floor_lowest, "at least 0.25");
  endtask

  // Four lanes on one bank while LOADs of another slot write the stores. A forced write
  // takes the bank one cycle in 16 at most, and the case is held to 0.25 all the same.
  // The loads write in image order, one bank after the next, so the aimed bank sees at
  // most one write in 64. The ruleset is large, so that the loads run with little gap
  // between them.
  localparam int FLOOR_LOAD_LITERALS = 2048;

  task automatic test_perf_floor_load();
    ppk_ruleset filler;
    ppk_rule rule;
    string message;
    string name;
    bit loaded;
    real lowest;
    int loads;
    tb_cycle_limit = 8000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.commit_on_b = 0;
    tb_init(4, 6);
    name = "four lanes aimed at one bank, loads running";
    filler = new(32'hFD00_0001);
    for (int n = 0; n < FLOOR_LOAD_LITERALS; n++) begin
      rule = new(n);
      rule.add(tb_spread_literal(n, 0));
      filler.add(rule);
    end
    message = tb_build(filler, "lane floor, loaded ruleset");
    if (message != "") begin
      tb_error($sformatf("lane floor, loaded ruleset refused: %s", message));
      return;
    end
    floor_load_aimed(0, FLOOR_AIMED_BANK, "qwjv", name, loaded);
    if (!loaded) return;
    floor_job_bytes = FLOOR_BYTES * FLOOR_JOBS_PER_LANE;
    floor_jobs_per_lane = 1;

    // Reload slot 7 for as long as the lanes scan
    floor_scanning = 0;
    loads = 0;
    fork
      floor_run(name, FLOOR_AIMED_BANK, 1, lowest, 1);
      begin
        wait (floor_scanning);
        while (floor_scanning) begin
          tb_load(7, filler);
          loads++;
          tb_retire(7);
          tb_wait_slot(7, SLOT_FREE, 50000, "loaded slot free");
        end
      end
    join
    tb_note($sformatf("lane floor, %s: %0d loads of %0d literal and %0d rule words during the run", name, loads,
                      filler.lit_words(), filler.rule_words()));

    // Count the load writes that took the aimed bank while the lanes scanned
    if (!PROBE_STORE_PRESENT)
      tb_error($sformatf("lane floor, %s: the load writes on bank %0d cannot be counted, the testbench has no probe of the stores' writes",
                         name, FLOOR_AIMED_BANK));
    $display("PERF lane floor, %s, load writes on bank %0d: %0d in the literal store and %0d in the rule store in %0d cycles",
             name, FLOOR_AIMED_BANK, probe_lit_writes, probe_rule_writes, probe_cycles);
    if (PROBE_STORE_PRESENT && probe_lit_writes + probe_rule_writes == 0)
      tb_error($sformatf("lane floor, %s: no load write took bank %0d while the lanes scanned", name, FLOOR_AIMED_BANK));
    floor_report("lane floor with loads running, lowest lane", lowest, "at least 0.25");
    floor_retire(0, LANES, name);
  endtask
