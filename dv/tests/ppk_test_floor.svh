// Lane floor, one ruleset limit at a time

  localparam int FLOOR_BYTES = 1000;
  localparam int FLOOR_JOBS_PER_LANE = 2;
  localparam int FLOOR_ROWS_LOG2 = 9;
  localparam int FLOOR_AIMED_PER_END = 2;
  localparam int FLOOR_AIMED_LEN = 32;

  real floor_lowest;
  real floor_aimed_lowest;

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

  function automatic bit floor_is_letter(input byte unsigned value);
    for (int i = 0; i < 8; i++) if (value == floor_letter(i / 2, i % 2)) return 1;
    return 0;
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

  function automatic int floor_row(input ppk_bytes bytes, input bit [31:0] key);
    return int'(ppk_rule_pkg::index_hash(floor_value(bytes), ppk_rule_pkg::len_class_of(bytes.size()), key))
           % (1 << FLOOR_ROWS_LOG2);
  endfunction

  // Bank of a word of a literal region, placed by the image key as the stores place it.
  // The placement comes from the design package, whose store_place the unit tests check.
  function automatic int floor_bank(input int first, input int words, input int offset, input bit [31:0] key);
    logic [ppk_pkg::RULE_ADDR_W-1:0] base;
    logic [ppk_pkg::RULE_ADDR_W-1:0] place;
    logic [ppk_pkg::STORE_BLOCK_W-1:0] blocks;
    base = first;
    place = offset;
    blocks = words / ppk_pkg::STORE_BANKS;
    place = ppk_pkg::store_place(place, blocks, key);
    return int'(ppk_pkg::store_bank(base + place));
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

  // Index reads: each fired class needs its row and the next, two rows of 4 and 1
  function automatic ppk_ruleset floor_index_reads();
    ppk_ruleset rs;
    ppk_bytes decoy;
    int rows [LANES*6];
    bit [31:0] key;
    bit [31:0] value;
    bit clash;
    int length;
    int found;
    int id;
    int count;
    count = LANES * 6;

    // Pick a key under which no two target rows meet or touch
    key = 32'hF200_0000;
    do begin
      key++;
      clash = 0;
      for (int t = 0; t < count; t++) rows[t] = floor_row(floor_pattern(t / 6, 2 + (t % 6) / 2, t % 2), key);
      for (int t = 0; t < count; t++)
        for (int u = 0; u < count; u++)
          if (t != u && (rows[t] == rows[u] || (rows[t] + 1) % (1 << FLOOR_ROWS_LOG2) == rows[u])) clash = 1;
    end while (clash && key < 32'hF200_0400);
    rs = new(key);
    rs.index_rows_log2 = FLOOR_ROWS_LOG2;

    // Lead a rule with each target and give its row four decoys
    id = 0;
    for (int t = 0; t < count; t++) begin
      length = 2 + (t % 6) / 2;
      floor_rule2(rs, id, floor_pattern(t / 6, length, t % 2), floor_byte(8'hF0 + t / 8), 40);
      id++;
      found = 0;
      for (int n = 0; n < 65536 && found < 4; n++) begin
        value = 0;
        for (int jj = 0; jj < length; jj++) value[8*jj+:8] = floor_decoy_byte(t, n, jj);
        if (floor_is_letter(value[7:0]) || floor_is_letter(value[15:8])) continue;
        if (int'(ppk_rule_pkg::index_hash(value, ppk_rule_pkg::len_class_of(length), key)) % (1 << FLOOR_ROWS_LOG2) == rows[t]) begin
          decoy = new();
          for (int jj = length - 1; jj >= 0; jj--) decoy.push(floor_decoy_byte(t, n, jj));
          floor_rule1(rs, id, decoy);
          id++;
          found++;
        end
      end
    end
    return rs;
  endfunction

  // Aimed literal word reads: two one-word literals per pattern end share their last
  // four bytes, each in a word that the key places in bank 0, with pads moving them
  // there. This is the known weakness of a payload built with the key.
  function automatic ppk_ruleset floor_aimed();
    ppk_ruleset rs;
    ppk_bytes target;
    ppk_bytes pad;
    int rows [LANES*2];
    int starts [LANES*2*FLOOR_AIMED_PER_END];
    bit [31:0] key;
    bit clash;
    bit forbidden;
    int row_fill [1 << FLOOR_ROWS_LOG2];
    int count;
    int blocks;
    int granule;
    int word;
    int need;
    int take;
    int id;
    int pad_serial;
    count = LANES * 2 * FLOOR_AIMED_PER_END;
    key = 32'hF300_0000;
    do begin
      key++;
      clash = 0;
      for (int g = 0; g < LANES * 2; g++) rows[g] = floor_row(floor_pattern(g / 2, 4, g % 2), key);
      for (int g = 0; g < LANES * 2; g++)
        for (int h = 0; h < LANES * 2; h++)
          if (g != h && (rows[g] == rows[h] || (rows[g] + 1) % (1 << FLOOR_ROWS_LOG2) == rows[h]
                         || (rows[h] + 1) % (1 << FLOOR_ROWS_LOG2) == rows[g]))
            clash = 1;
    end while (clash && key < 32'hF300_0400);
    rs = new(key);
    rs.index_rows_log2 = FLOOR_ROWS_LOG2;
    for (int r = 0; r < (1 << FLOOR_ROWS_LOG2); r++) row_fill[r] = 0;
    for (int g = 0; g < LANES * 2; g++) begin
      row_fill[rows[g]] = 4;
      row_fill[(rows[g] + 1) % (1 << FLOOR_ROWS_LOG2)] = 4;
    end

    // Find the words of bank 0 under the key for a region of whole blocks. The region
    // size enters the placement, so grow it until the last target fits.
    blocks = (1 << FLOOR_ROWS_LOG2) / ppk_pkg::STORE_BANKS + 1;
    forever begin
      word = 1 << FLOOR_ROWS_LOG2;
      for (int t = 0; t < count; t++) begin
        while (word < ppk_pkg::STORE_BANKS * blocks
               && floor_bank(0, ppk_pkg::STORE_BANKS * blocks, word, key) != 0)
          word++;
        starts[t] = word;
        word += 1;
      end
      if (starts[count - 1] < ppk_pkg::STORE_BANKS * blocks) break;
      blocks++;

      // Return the ruleset without rules when the store is too small, so that the builder refuses it
      if (blocks > ppk_pkg::LIT_STORE_WORDS / ppk_pkg::STORE_BANKS) begin
        tb_error("lane floor, aimed word reads: the literal store has too few words in bank 0");
        return rs;
      end
    end
    tb_note($sformatf("lane floor, aimed word reads: last aimed literal at word %0d of a %0d-word region",
                      starts[count - 1], ppk_pkg::STORE_BANKS * blocks));

    granule = 4 * (1 << FLOOR_ROWS_LOG2);
    id = 0;
    pad_serial = 0;
    for (int t = 0; t <= count; t++) begin
      need = (t < count) ? 4 * starts[t] - granule : 4 * ppk_pkg::STORE_BANKS * blocks - granule;

      // Pad with literals of whole granules in rows that stay below four entries.
      // A pad over 40 bytes must not cross a second word boundary, or the builder
      // skips granules before it.
      while (need > 0) begin
        take = (granule % 4 == 0) ? 8 : 4 - granule % 4;
        if (take > need) take = need;
        do begin
          pad = floor_never(3 + pad_serial % 8, pad_serial / 8, 8 * take);
          pad_serial++;
          forbidden = row_fill[floor_row(pad, key)] >= 3;
        end while (forbidden);
        row_fill[floor_row(pad, key)]++;
        floor_rule1(rs, id, pad);
        id++;
        need -= take;
        granule += take;
      end
      if (t == count) break;

      // Add the target: marked bytes, then nine bytes of the pattern
      target = new();
      target.push(8'hC0 | 8'(t));
      while (target.size() < FLOOR_AIMED_LEN - 9) target.push(8'hE5);
      target.append(floor_pattern(t / (2 * FLOOR_AIMED_PER_END), 9, (t / FLOOR_AIMED_PER_END) % 2), 0, 9);
      floor_rule1(rs, id, target);
      id++;
      granule = 4 * starts[t] + FLOOR_AIMED_LEN / 8;
    end
    return rs;
  endfunction

  // Count the aimed literals of an image that start a word in bank 0
  function automatic int floor_bank_zero_starts(input ppk_ruleset rs, input int lit_first);
    bit [255:0] beat;
    bit [63:0] entry;
    int count;
    count = 0;
    for (int e = 0; e < 4 * (1 << rs.index_rows_log2); e++) begin
      beat = rs.image_beat(rs.lit_beat() + e / 4);
      entry = beat[64*(e%4)+:64];
      if (entry[6:1] == 6'(FLOOR_AIMED_LEN - 1) && entry[33:32] == 2'd0
          && floor_bank(lit_first, rs.lit_words, int'(entry[45:32]) / 4, rs.key) == 0)
        count++;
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

  // Literal store words: a literal of 40 pattern bytes, held in two words, ends at
  // every position
  function automatic ppk_ruleset floor_lit_words();
    ppk_ruleset rs;
    int id;
    rs = new(32'hF800_0001);
    id = 0;
    for (int lane = 0; lane < LANES; lane++)
      for (int phase = 0; phase < 2; phase++) begin
        floor_rule_kind(rs, id, floor_pattern(lane, 40, phase), LIT_EXACT);
        id++;
      end
    return rs;
  endfunction

  // Build a ruleset one past a limit and check that the builder names the limit
  function automatic void floor_refuse(input string limit, input ppk_ruleset rs);
    string message;
    message = rs.build();
    if (message.len() < limit.len() || message.substr(0, limit.len() - 1) != limit)
      tb_error($sformatf("lane floor, builder limits: %s not refused, builder said \"%s\"", limit, message));
    else
      tb_note($sformatf("lane floor, builder limits: refused, %s", message));
  endfunction

  // Rulesets one past each per-position limit
  function automatic void floor_limits();
    ppk_ruleset rs;
    rs = floor_examined();
    floor_rule_kind(rs, 900, floor_pattern(0, 12, 0), LIT_EXACT);
    floor_refuse("literals examined at one position", rs);

    rs = floor_items();
    floor_rule_kind(rs, 900, floor_pattern(0, 5, 0), LIT_APPROX);
    floor_refuse("verifier items at one position", rs);

    rs = new(32'hF900_0001);
    floor_rule_kind(rs, 0, floor_pattern(0, 40, 0), LIT_EXACT);
    floor_rule_kind(rs, 1, floor_pattern(0, 4, 0), LIT_EXACT);
    floor_refuse("literal store words at one position", rs);

    rs = new(32'hF900_0002);
    for (int r = 0; r < 3; r++) begin
      floor_rule_kind(rs, r, floor_pattern(0, 2, 0), LIT_EXACT);
      floor_rule_kind(rs, 10 + r, floor_pattern(0, 2, 0), LIT_NOCASE);
      floor_rule_kind(rs, 20 + r, floor_pattern(0, 3, 0), LIT_EXACT);
      floor_rule_kind(rs, 30 + r, floor_pattern(0, 4, 0), LIT_EXACT);
    end
    floor_refuse("rule store words at one position", rs);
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

  // Load a case into the slot, run one job per lane at once and check each lane's rate
  // An aimed case reports its rate beside the floor and is not held to it. With one
  // payload every lane scans lane 0's pattern.
  task automatic floor_case(input string name, input int slot, input ppk_ruleset rs, input bit aimed = 0,
                            input bit one_payload = 0);
    string message;
    longint unsigned total_bytes;
    longint unsigned total_scan;
    longint unsigned busy;
    ppk_bytes pattern;
    int first_job;
    int job;
    int bank_zero;
    real rate;

    message = rs.build();
    if (message != "") begin
      tb_error($sformatf("lane floor, %s: image builder refused the ruleset: %s", name, message));
      return;
    end
    tb_note($sformatf("lane floor, %s: %0d rules, %0d literal words, %0d rule words, key 0x%08h",
                      name, rs.num_rules(), rs.lit_words, rs.rule_words, rs.key));
    tb_load_regions(slot, rs, 0, rs.lit_words, 0, rs.rule_words, LOAD_OK, 1);

    // Check from the image that every aimed literal starts in bank 0
    if (aimed) begin
      bank_zero = floor_bank_zero_starts(rs, 0);
      tb_note($sformatf("lane floor, %s: %0d of %0d aimed literals start in bank 0", name,
                        bank_zero, 2 * FLOOR_AIMED_PER_END * LANES));
      if (bank_zero != 2 * FLOOR_AIMED_PER_END * LANES)
        tb_error($sformatf("lane floor, %s: only %0d aimed literals start in bank 0", name, bank_zero));
    end

    // Queue two jobs per lane so that every lane scans, each job on its own pattern
    tb_hold_doorbell = 1;
    first_job = int'(tb_job_serial % JOBS);
    for (int j = 0; j < FLOOR_JOBS_PER_LANE * LANES; j++) begin
      pattern = floor_pattern(one_payload ? 0 : j % LANES, FLOOR_BYTES, 1);
      tb_payload_len = FLOOR_BYTES;
      for (int i = 0; i < FLOOR_BYTES; i++) tb_payload[i] = pattern.get(i);
      js_segments = 1;
      tb_submit(j % LANES, 32'(2400 + 8 * slot + j), slot, tb_slot_epoch[slot], 3, 32'd0, 16, job);
      tb_job_defaults();
    end
    tb_hold_doorbell = 0;
    perf_counters_clear();
    tb_doorbells();
    tb_drain(1000000, {"lane floor jobs, ", name});
    perf_counters_read({"lane floor, ", name});

    // Share the bytes out by scan cycles and divide by the cycles each lane worked
    total_bytes = 0;
    total_scan = 0;
    for (int j = first_job; j < first_job + FLOOR_JOBS_PER_LANE * LANES; j++) total_bytes += job_scanned[j % JOBS];
    for (int lane = 0; lane < LANES; lane++) total_scan += lane_state_cycles(lane, LS_SCAN);
    for (int lane = 0; lane < LANES; lane++) begin
      busy = lane_state_cycles(lane, LS_SCAN) + lane_state_cycles(lane, LS_REPLAY)
             + lane_state_cycles(lane, LS_END) + lane_state_cycles(lane, LS_VERIFIER)
             + lane_state_cycles(lane, LS_TRACKER);
      if (lane_state_cycles(lane, LS_SCAN) == 0 || total_scan == 0) begin
        tb_error($sformatf("lane floor, %s: lane %0d scanned nothing", name, lane));
        continue;
      end
      rate = real'(total_bytes) * real'(lane_state_cycles(lane, LS_SCAN)) / real'(total_scan) / real'(busy);
      if (aimed) begin
        if (rate < floor_aimed_lowest) floor_aimed_lowest = rate;
        perf_report($sformatf("lane floor, %s, lane %0d", name, lane), rate, "bytes per cycle",
                    "none, payload aimed with the key");
        continue;
      end
      if (rate < floor_lowest) floor_lowest = rate;
      perf_report($sformatf("lane floor, %s, lane %0d", name, lane), rate, "bytes per cycle", "at least 0.25");
      if (rate < 0.25)
        tb_error($sformatf("lane floor, %s: lane %0d at %0.3f bytes per cycle, below 0.25", name, lane, rate));
    end

    tb_retire(slot);
    tb_wait_slot(slot, SLOT_FREE, 50000, {"lane floor slot free after ", name});
  endtask

  // Every lane on payload that drives one limit to its bound
  task automatic test_perf_floor();
    tb_cycle_limit = 4000000;
    tb_memory_fixed(PERF_LATENCY);
    u_mem.commit_on_b = 0;
    tb_init(4, 5);
    floor_lowest = 1.0e9;
    floor_aimed_lowest = 1.0e9;
    tb_note("lane floor: builder limits");
    floor_limits();
    floor_case("candidate stream", 0, floor_candidates());
    floor_case("index rows", 1, floor_index_reads());
    floor_case("literals examined", 2, floor_examined());
    floor_case("verifier items", 3, floor_items());
    floor_case("literal store words", 4, floor_lit_words());
    floor_case("rule store words", 5, floor_rule_words());
    floor_case("component events", 6, floor_events());
    floor_case("rule store words, one payload on four lanes", 5, floor_rule_words(), 0, 1);
    perf_report("lane floor, lowest lane", floor_lowest, "bytes per cycle", "at least 0.25");
    floor_case("aimed word reads", 7, floor_aimed(), 1);
    perf_report("lane floor, aimed word reads, lowest lane", floor_aimed_lowest, "bytes per cycle",
                "none, payload aimed with the key");
  endtask
