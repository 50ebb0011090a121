// Ruleset compile and rule store placement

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

      if (rule_count < 1) return "rules per ruleset: none";
      if (rule_count > MAX_RULES) return $sformatf("rules per ruleset: %0d above %0d", rule_count, MAX_RULES);

      cr_base = cr_id.size();
      cc_base = cc_lit.size();
      cr_size = 0;
      lt_base = lt_kind.size();
      lt_size = 0;
      exact_count = 0;
      approx_count = 0;
      max_span = 0;
      has_counter = 0;
      for (int i = 0; i < 16384; i++) sc_lit_hash_head[i] = -1;
      for (int r = 0; r < MAX_RULES; r++) sc_rule_seen[r] = 0;

      // Walk the rules and compile each component
      entry = rule_head;
      while (entry >= 0) begin
        if (re_count[entry] < 1) return $sformatf("components per rule: rule %0d has none", re_id[entry]);
        if (re_count[entry] > MAX_COMPONENTS)
          return $sformatf("components per rule: %0d above %0d in rule %0d", re_count[entry], MAX_COMPONENTS,
                           re_id[entry]);
        if (re_id[entry] < 0 || re_id[entry] >= MAX_RULES)
          return $sformatf("rule number %0d outside 0 to 4095", re_id[entry]);
        if (sc_rule_seen[re_id[entry]]) return $sformatf("rule number %0d used twice", re_id[entry]);
        sc_rule_seen[re_id[entry]] = 1;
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
              return $sformatf("approximate literal length: %0d outside %0d to %0d in rule %0d", n, MIN_APPROX_LEN,
                               MAX_APPROX_LEN, re_id[entry]);
          end else if (n < 1 || n > MAX_EXACT_LEN) begin
            return $sformatf("exact literal length: %0d outside 1 to %0d in rule %0d", n, MAX_EXACT_LEN, re_id[entry]);
          end
          if (ca_offset[comp] < 0 || ca_offset[comp] > MAX_ANCHOR || ca_depth[comp] < 0 || ca_depth[comp] > MAX_ANCHOR ||
              ca_within[comp] < 0 || ca_within[comp] > MAX_ANCHOR)
            return $sformatf("anchors: offset %0d, depth %0d, within %0d outside 0 to %0d in rule %0d component %0d",
                             ca_offset[comp], ca_depth[comp], ca_within[comp], MAX_ANCHOR, re_id[entry], k);
          if (k > 0) begin
            if (ca_gap_max[comp] > MAX_GAP)
              return $sformatf("gap maximum: %0d above %0d in rule %0d component %0d", ca_gap_max[comp], MAX_GAP,
                               re_id[entry], k);
            if (ca_gap_min[comp] < 0 || ca_gap_min[comp] > ca_gap_max[comp])
              return $sformatf("gap maximum: gap %0d to %0d in rule %0d component %0d", ca_gap_min[comp],
                               ca_gap_max[comp], re_id[entry], k);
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
                return $sformatf("bitmap form: horizon %0d above %0d in rule %0d component %0d", horizon,
                                 MAX_BITMAP_HORIZON, re_id[entry], k);
              form = FORM_BITMAP;
            end else if (ca_form[comp] == LINK_AUTO && horizon <= MAX_BITMAP_HORIZON) begin
              form = FORM_BITMAP;
            end
            span += ca_gap_max[comp];
          end
          span += kind >= KIND_APPROX ? n + 1 : n;
          cc_lit.push_back(found);
          cc_rule.push_back(cr_size - 1);
          cc_k.push_back(k);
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


      // Count the records of each literal and list its components in rule order
      for (int l = 0; l < lt_size; l++) begin
        sc_comp_head[l] = -1;
        sc_comp_tail[l] = -1;
      end
      for (int c = cc_base; c < cc_lit.size(); c++) begin
        lit = cc_lit[c];
        lt_records[lt_base + lit] = lt_records[lt_base + lit] + 1;
        sc_comp_next[c - cc_base] = -1;
        if (sc_comp_tail[lit] >= 0) sc_comp_next[sc_comp_tail[lit] - cc_base] = c;
        else sc_comp_head[lit] = c;
        sc_comp_tail[lit] = c;
      end
      for (int l = 0; l < lt_size; l++)
        if (lt_records[lt_base + l] > MAX_RECORDS_PER_LIT)
          return $sformatf("component records per literal: %0d above %0d", lt_records[lt_base + l],
                           MAX_RECORDS_PER_LIT);

      // Total the one-byte records read for each byte value
      record_count = 0;
      sc_one_bytes.delete();
      for (int l = 0; l < lt_size; l++)
        if (lt_kind[lt_base + l] != KIND_APPROX && lt_len[lt_base + l] == 1) sc_one_bytes.push_back(l);
      for (int b = 0; b < 256; b++) begin
        total = 0;
        for (int i = 0; i < sc_one_bytes.size(); i++)
          if (this.one_byte_matches(sc_one_bytes[i], b)) total += lt_records[lt_base + sc_one_bytes[i]];
        sc_byte_rec_count[b] = total;
        if (total > MAX_RECORDS_PER_LIT)
          return $sformatf("component records per literal: byte 0x%02x has %0d above %0d", b, total,
                           MAX_RECORDS_PER_LIT);
        record_count += total;
      end
      for (int l = 0; l < lt_size; l++)
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] > 1) record_count += lt_records[lt_base + l];
      if ((record_count + 1) / 2 > RULE_STORE_WORDS)
        return $sformatf("rule store words of an image: %0d above %0d", (record_count + 1) / 2, RULE_STORE_WORDS);
      return "";
    endfunction

    // One-byte literal on payload byte b
    function bit one_byte_matches(int l, int b);
      int first_byte;
      if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] != 1) return 0;
      first_byte = lt_bytes[lt_off[lt_base + l]];
      if (lt_kind[lt_base + l] == KIND_NOCASE) return first_byte == rs_fold_table[index][b];
      return first_byte == b;
    endfunction

    // Record runs of the ruleset
    function void fill_runs();
      int id;
      int n;
      ct_clear();
      for (int b = 0; b < 256; b++) cm_fold[b] = rs_fold_table[index][b];
      for (int l = 0; l < lt_size; l++) begin
        sc_lit_run[l] = -1;
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        id = ct_add(RUN_EXACT, lt_kind[lt_base + l] == KIND_NOCASE, 0, -1, lt_records[lt_base + l]);
        n = lt_len[lt_base + l];
        for (int j = 0; j < n; j++) ct_push(id, lt_bytes[lt_off[lt_base + l] + j]);
        sc_lit_run[l] = id;
      end
      for (int b = 0; b < 256; b++) begin
        sc_byte_run[b] = -1;
        if (sc_byte_rec_count[b] == 0) continue;
        id = ct_add(RUN_BYTE, 0, b, -1, sc_byte_rec_count[b]);
        ct_push(id, b);
        sc_byte_run[b] = id;
      end
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] != KIND_APPROX) continue;
        id = ct_add(RUN_APPROX, lt_nocase[lt_base + l], 0, -1, lt_records[lt_base + l]);
        n = lt_len[lt_base + l];
        for (int j = 0; j < n; j++) ct_push(id, lt_bytes[lt_off[lt_base + l] + j]);
        sc_lit_run[l] = id;
      end
    endfunction

    // Placement order, most constrained first
    function void order_runs(int mode);
      int position;
      int e;
      int d;
      for (int r = 0; r < ct_count_runs; r++) begin
        d = 0;
        e = ct_edge_head[r];
        while (e >= 0) begin
          d++;
          e = ct_edge_next[e];
        end
        if (mode == 2) d = 8 * ct_records[r] + (d > 7 ? 7 : d);
        if (d > 255) d = 255;
        if (ct_kind[r] != RUN_EXACT) d = 256;
        sc_degree[r] = d;
      end
      for (int d2 = 0; d2 < 257; d2++) sc_order_count[d2] = 0;
      for (int r = 0; r < ct_count_runs; r++) sc_order_count[sc_degree[r]]++;
      position = 0;
      for (int d2 = 256; d2 >= 0; d2--) begin
        e = sc_order_count[d2];
        sc_order_count[d2] = position;
        position += e;
      end
      for (int i = 0; i < ct_count_runs; i++) begin
        int r;
        r = mode == 1 ? ct_count_runs - 1 - i : i;
        ct_order[sc_order_count[sc_degree[r]]] = r;
        sc_order_count[sc_degree[r]]++;
      end
    endfunction

    // First-fit record placement
    function int place_runs_once(int mode);
      int r;
      int n;
      int p;
      int frontier;
      int even_frontier;
      int last_records;
      int last_place;
      bit [63:0] last_forbidden;
      int e;
      int end_word;
      bit [63:0] forbidden;
      bit [63:0] columns;
      bit free;
      for (int i = 0; i < MAX_RECORDS; i++) cm_slot_used[i] = 0;
      for (int i = 0; i < ct_count_runs; i++) ct_first[i] = -1;
      this.order_runs(mode);
      frontier = 0;
      even_frontier = 0;
      last_records = 0;
      last_forbidden = 0;
      last_place = 0;
      end_word = 0;
      for (int i = 0; i < ct_count_runs; i++) begin
        r = ct_order[i];
        n = ct_records[r];
        forbidden = 0;
        e = ct_edge_head[r];
        while (e >= 0) begin
          if (ct_first[ct_edge_other[e]] >= 0) forbidden |= ct_columns[ct_edge_other[e]];
          e = ct_edge_next[e];
        end
        p = n % 2 == 0 ? even_frontier : frontier;

        // Start past the last place of a run of the same size and columns to avoid, since
        // no slot before it has become free
        if (n == last_records && forbidden == last_forbidden && last_place > p) p = last_place;
        ct_first[r] = -1;
        while (ct_first[r] < 0 && p + n <= MAX_RECORDS) begin
          free = 1;
          for (int j = 0; j < n && free; j++) if (cm_slot_used[p + j]) free = 0;
          if (free) begin
            columns = record_columns(p, n);
            if ((columns & forbidden) == 0) begin
              ct_first[r] = p;
              ct_columns[r] = columns;
            end
          end
          p += n % 2 == 0 ? 2 : 1;
        end
        if (ct_first[r] < 0) return -1 - r;
        last_records = n;
        last_forbidden = forbidden;
        last_place = ct_first[r];
        for (int j = 0; j < n; j++) cm_slot_used[ct_first[r] + j] = 1;
        while (frontier < MAX_RECORDS && cm_slot_used[frontier]) frontier++;
        while (even_frontier < MAX_RECORDS && (cm_slot_used[even_frontier] || cm_slot_used[even_frontier + 1]))
          even_frontier += 2;
        if ((ct_first[r] + n - 1) / 2 + 1 > end_word) end_word = (ct_first[r] + n - 1) / 2 + 1;
      end
      return end_word;
    endfunction

    function string run_name(int r);
      string text;
      if (ct_kind[r] == RUN_BYTE) return $sformatf("byte 0x%02x", ct_byte[r]);
      text = "";
      for (int j = 0; j < ct_len[r]; j++) text = $sformatf("%s%c", text, ct_bytes[ct_off[r] + j]);
      return {"'", text, "'"};
    endfunction

    // Place the records once, before the key loop, because placement takes no key
    function string place_records();
      int words;
      int failed;
      this.fill_runs();
      ct_build_edges();
      failed = -1;
      words = -1;
      for (int mode = 0; mode < 3 && words < 0; mode++) begin
        words = this.place_runs_once(mode);
        if (words < 0) failed = -1 - words;
        else if (words > RULE_STORE_WORDS) begin
          failed = -1;
          words = -1;
        end
      end
      if (words < 0 && failed >= 0)
        return $sformatf("rule store banks at one position: %s and the runs it can match with cannot take distinct banks",
                         this.run_name(failed));
      if (words < 0)
        return $sformatf("rule store banks at one position: %0d records cannot take distinct banks in %0d lines",
                         record_count, MAX_RULE_LINES);

      // List the records in rule order
      rule_line_count = (words + STORE_COLUMNS - 1) / STORE_COLUMNS;
      rule_word_count = words < STORE_COLUMNS ? words : STORE_COLUMNS * rule_line_count;
      for (int i = 0; i < 2 * rule_word_count; i++) sc_rec_comp[i] = -1;
      for (int l = 0; l < lt_size; l++) begin
        if (sc_lit_run[l] < 0) continue;
        sc_lit_first_rec[l] = ct_first[sc_lit_run[l]];
        sc_lit_nrec[l] = lt_records[lt_base + l];
        this.put_records(l, sc_lit_first_rec[l]);
      end
      for (int b = 0; b < 256; b++) begin
        if (sc_byte_run[b] < 0) continue;
        sc_byte_rec_first[b] = ct_first[sc_byte_run[b]];
        words = sc_byte_rec_first[b];
        for (int i = 0; i < sc_one_bytes.size(); i++)
          if (this.one_byte_matches(sc_one_bytes[i], b)) begin
            this.put_records(sc_one_bytes[i], words);
            words += lt_records[lt_base + sc_one_bytes[i]];
          end
      end
      this.count_records();
      return "";
    endfunction

    function void put_records(int l, int first);
      int c;
      c = sc_comp_head[l];
      while (c >= 0) begin
        sc_rec_comp[first] = c;
        first++;
        c = sc_comp_next[c - cc_base];
      end
    endfunction

    // Worst events and rule store words at one end position. An exact run anchors its
    // suffixes, its approximate runs and one one-byte run. A one-byte run and an
    // approximate run anchor the approximate runs near one of them.
    function void count_records();
      int e;
      int m;
      int records;
      int words;
      int byte_records;
      int byte_words;
      int near;
      int any_byte_records;
      int any_byte_words;
      events_most = 0;
      rule_words_most = 0;
      approx_most = 0;
      approx_records_most = 0;
      approx_words_most = 0;
      any_byte_records = 0;
      any_byte_words = 0;
      for (int r = 0; r < ct_count_runs; r++) begin
        if (ct_kind[r] == RUN_BYTE) begin
          if (ct_records[r] > any_byte_records) any_byte_records = ct_records[r];
          if (record_words_of(ct_first[r], ct_records[r]) > any_byte_words)
            any_byte_words = record_words_of(ct_first[r], ct_records[r]);
        end
        if (ct_kind[r] != RUN_APPROX) continue;
        ct_group_records[r] = ct_records[r];
        ct_group_words[r] = record_words_of(ct_first[r], ct_records[r]);
        near = 1;
        e = ct_edge_head[r];
        while (e >= 0) begin
          m = ct_edge_other[e];
          if (ct_kind[m] == RUN_APPROX) begin
            ct_group_records[r] += ct_records[m];
            ct_group_words[r] += record_words_of(ct_first[m], ct_records[m]);
            near++;
          end
          e = ct_edge_next[e];
        end
        if (near > approx_most) approx_most = near;
        if (ct_group_records[r] > approx_records_most) approx_records_most = ct_group_records[r];
        if (ct_group_words[r] > approx_words_most) approx_words_most = ct_group_words[r];
      end
      for (int r = 0; r < ct_count_runs; r++) begin
        records = ct_records[r];
        words = record_words_of(ct_first[r], ct_records[r]);
        if (ct_kind[r] == RUN_EXACT) begin
          byte_records = 0;
          byte_words = 0;
          e = ct_edge_head[r];
          while (e >= 0) begin
            m = ct_edge_other[e];
            if ((ct_kind[m] == RUN_EXACT && ct_len[m] <= ct_len[r]) || ct_kind[m] == RUN_APPROX) begin
              records += ct_records[m];
              words += record_words_of(ct_first[m], ct_records[m]);
            end else if (ct_kind[m] == RUN_BYTE) begin
              if (ct_records[m] > byte_records) byte_records = ct_records[m];
              if (record_words_of(ct_first[m], ct_records[m]) > byte_words)
                byte_words = record_words_of(ct_first[m], ct_records[m]);
            end
            e = ct_edge_next[e];
          end
          records += byte_records;
          words += byte_words;
        end else if (ct_kind[r] == RUN_BYTE) begin
          records += approx_records_most;
          words += approx_words_most;
        end else begin
          records = ct_group_records[r] + any_byte_records;
          words = ct_group_words[r] + any_byte_words;
        end
        if (records > events_most) events_most = records;
        if (words > rule_words_most) rule_words_most = words;
      end
    endfunction

    function int events_per_position();
      return events_most;
    endfunction

    function string check_record_counts();
      if (rule_words_most > MAX_RULE_WORDS_PER_POS)
        return $sformatf("rule store words read at one position: %0d above %0d", rule_words_most,
                         MAX_RULE_WORDS_PER_POS);
      if (events_most > MAX_EVENTS_PER_POS)
        return $sformatf("component events at one position: %0d above %0d", events_most, MAX_EVENTS_PER_POS);
      return "";
    endfunction
