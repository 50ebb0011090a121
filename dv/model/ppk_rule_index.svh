// Index classes, ties, counts and keys

    // Group literals by ix_key
    function void group_by_key(int len_class);
      int slot;
      int g;

      // Clear only the slots of the class's keys and their adjacent keys, which find_group reads
      for (int l = 0; l < lt_size; l++)
        if (ix_class[l] == len_class) begin
          gp_head[this.group_slot(ix_key[l])] = -1;
          gp_head[this.group_slot(ix_key[l] ^ 64'd1)] = -1;
        end
      for (int l = 0; l < lt_size; l++) begin
        ix_group[l] = -1;
        if (ix_class[l] != len_class) continue;
        slot = this.group_slot(ix_key[l]);
        g = gp_head[slot];
        while (g >= 0 && ix_key[g] != ix_key[l]) g = gp_next[g];
        if (g < 0) begin
          gp_next[l] = gp_head[slot];
          gp_head[slot] = l;
          gp_count[l] = 0;
          gp_mask[l] = 0;
          gp_member_head[l] = -1;
          gp_member_tail[l] = -1;
          g = l;
        end
        ix_group[l] = g;
        gp_member_next[l] = -1;
        if (gp_member_tail[g] >= 0) gp_member_next[gp_member_tail[g]] = l;
        else gp_member_head[g] = l;
        gp_member_tail[g] = l;
        gp_count[g] = gp_count[g] + 1;
        gp_mask[g] = gp_mask[g] | (1 << (lt_len[lt_base + l] < 8 ? lt_len[lt_base + l] - 4 : 4));
      end
    endfunction

    function int group_slot(bit [63:0] key_value);
      return int'((key_value[31:0] ^ (key_value[63:32] * 32'd40503)) % 32'd16384);
    endfunction

    function int find_group(bit [63:0] key_value);
      int g;
      g = gp_head[this.group_slot(key_value)];
      while (g >= 0 && ix_key[g] != key_value) g = gp_next[g];
      return g;
    endfunction

    // Largest tie class and adjacent pair
    function void count_ties(int len_class, int rows_log2);
      int other;
      for (int l = 0; l < lt_size; l++)
        if (ix_class[l] == len_class) ix_key[l] = tie_id(len_class, ix_last8[l], rows_log2);
      this.group_by_key(len_class);
      tied_most = 0;
      adjacent_most = 0;
      for (int l = 0; l < lt_size; l++) begin
        if (ix_class[l] != len_class || ix_group[l] != l) continue;
        if (gp_count[l] > tied_most) tied_most = gp_count[l];
        other = this.find_group(ix_key[l] ^ 64'd1);
        if (other >= 0 && gp_count[l] + gp_count[other] > adjacent_most) adjacent_most = gp_count[l] + gp_count[other];
      end
    endfunction

    function bit [63:0] folded_last8(int l);
      bit [63:0] value;
      int n;
      int off;
      n = lt_len[lt_base + l];
      off = lt_off[lt_base + l];
      value = 0;
      for (int j = 0; j < FP_BYTES && j < n; j++) value[8 * j +: 8] = rs_fold_table[index][lt_bytes[off + n - 1 - j]];
      return value;
    endfunction

    function int granules_of(int l);
      return (lt_len[lt_base + l] + 7) / 8;
    endfunction

    // Classes, rows, ties and key-independent counts
    function string prepare_index();
      int n;
      int forced;
      int one_byte;
      int multi_byte;
      int tail_most;
      int mid_most;
      int long_most;
      int long_words;
      int columns;
      int examined;
      int items;

      for (int c = 0; c < LEN_CLASSES; c++) begin
        wk_entries[c] = 0;
        rs_rows_log2[index][c] = 0;
        rs_columns_log2[index][c] = 0;
        rs_first_column[index][c] = 0;
      end
      multi_byte = 0;
      for (int l = 0; l < lt_size; l++) begin
        ix_class[l] = -1;
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        ix_class[l] = len_class_of(lt_len[lt_base + l]);
        ix_last8[l] = this.folded_last8(l);
        wk_entries[ix_class[l]]++;
        multi_byte = 1;
      end

      // Double rows while a tie limit fails
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        forced = rs_force_rows[index][c];
        if (forced != 0 && (forced < MIN_ROWS_LOG2 || forced > MAX_ROWS_LOG2))
          return $sformatf("index rows of a present length class: 2^%0d outside 2^%0d to 2^%0d", forced,
                           MIN_ROWS_LOG2, MAX_ROWS_LOG2);
        n = MIN_ROWS_LOG2;
        while ((4 << n) < wk_entries[c] && n < MAX_ROWS_LOG2) n++;
        if (forced != 0) n = forced;
        this.count_ties(c, n);
        while ((tied_most > MAX_TIED_PER_ROW || adjacent_most > MAX_TIED_ADJACENT) && forced == 0 &&
               n < MAX_ROWS_LOG2) begin
          n++;
          this.count_ties(c, n);
        end
        if (tied_most > MAX_TIED_PER_ROW)
          return $sformatf("exact literals tied to one index row: %0d above %0d", tied_most, MAX_TIED_PER_ROW);
        if (adjacent_most > MAX_TIED_ADJACENT)
          return $sformatf("exact literals tied to two adjacent index rows: %0d above %0d", adjacent_most,
                           MAX_TIED_ADJACENT);
        wk_base_rows[c] = n;
        rs_rows_log2[index][c] = n;
      end

      // Count without fingerprint collisions
      one_byte = 0;
      for (int b = 0; b < 256; b++) if (sc_byte_run[b] >= 0) one_byte = 1;
      this.count_tails();
      tail_most = tail_most_value;
      mid_most = 0;
      if (wk_entries[2] > 0) begin
        for (int l = 0; l < lt_size; l++)
          if (ix_class[l] == 2) ix_key[l] = tie_id(2, ix_last8[l], rs_rows_log2[index][2]);
        this.group_by_key(2);
        for (int l = 0; l < lt_size; l++)
          if (ix_class[l] == 2 && ix_group[l] == l && this.lengths_in(gp_mask[l]) > mid_most)
            mid_most = this.lengths_in(gp_mask[l]);
      end
      long_most = 0;
      long_words = 0;
      if (wk_entries[3] > 0) begin
        for (int l = 0; l < lt_size; l++) if (ix_class[l] == 3) ix_key[l] = ix_last8[l];
        this.group_by_key(3);
        for (int l = 0; l < lt_size; l++) gp_first[l] = 0;
        for (int l = 0; l < lt_size; l++)
          if (ix_class[l] == 3) gp_first[ix_group[l]] = gp_first[ix_group[l]] + this.granules_of(l);
        for (int l = 0; l < lt_size; l++) begin
          if (ix_class[l] != 3 || ix_group[l] != l) continue;
          if (gp_count[l] > long_most) long_most = gp_count[l];
          if ((gp_first[l] + 3) / 4 > long_words) long_words = (gp_first[l] + 3) / 4;
        end
      end
      // Refuse an image too large for 64 lines
      columns = this.fewest_columns();
      if (columns > STORE_COLUMNS)
        return $sformatf("literal store words of an image: %0d above %0d (%0d columns at %0d lines)",
                         STORE_COLUMNS * columns, LIT_STORE_WORDS, columns, MAX_LIT_LINES);

      examined = one_byte + (tail_most > mid_most ? tail_most : mid_most) + long_most + approx_most;
      items = multi_byte + one_byte + approx_most;
      if (examined > MAX_EXAMINED_PER_POS)
        return $sformatf("literals examined at one position: %0d above %0d", examined, MAX_EXAMINED_PER_POS);
      if (items > MAX_ITEMS_PER_POS)
        return $sformatf("verifier items at one position: %0d above %0d", items, MAX_ITEMS_PER_POS);
      items_most = items;
      if (long_words > MAX_LIT_WORDS_PER_POS)
        return $sformatf("literal store words read at one position: %0d above %0d", long_words,
                         MAX_LIT_WORDS_PER_POS);
      return "";
    endfunction

    // Fewest columns at 64 lines
    function int fewest_columns();
      int granules;
      int columns;
      columns = this.lay_shares(MAX_LIT_LINES);
      for (int c = 2; c < LEN_CLASSES; c++) begin
        granules = 0;
        for (int l = 0; l < lt_size; l++) if (ix_class[l] == c) granules += this.granules_of(l);
        columns += (granules + 4 * MAX_LIT_LINES - 1) / (4 * MAX_LIT_LINES);
      end
      return columns;
    endfunction

    // Exact tail counts of classes 0 and 1
    function void count_tails();
      int p0;

      // Clear only the pairs that this ruleset's tails read
      for (int l = 0; l < lt_size; l++)
        if (ix_class[l] == 0 || ix_class[l] == 1) sc_pair_count[ix_last8[l][15:0]] = 0;
      pair_most_value = 0;
      for (int l = 0; l < lt_size; l++)
        if (ix_class[l] == 0) begin
          sc_pair_count[ix_last8[l][15:0]]++;
          if (sc_pair_count[ix_last8[l][15:0]] > pair_most_value) pair_most_value = sc_pair_count[ix_last8[l][15:0]];
        end
      tail_most_value = pair_most_value;
      if (wk_entries[1] == 0) return;
      for (int l = 0; l < lt_size; l++) if (ix_class[l] == 1) ix_key[l] = {40'd0, ix_last8[l][23:0]};
      this.group_by_key(1);
      for (int l = 0; l < lt_size; l++) begin
        if (ix_class[l] != 1 || ix_group[l] != l) continue;
        p0 = sc_pair_count[ix_last8[l][15:0]];
        if (gp_count[l] + p0 > tail_most_value) tail_most_value = gp_count[l] + p0;
      end
    endfunction

    function int lengths_in(int mask);
      int count;
      count = 0;
      for (int i = 0; i < 5; i++) if (mask & (1 << i)) count++;
      return count;
    endfunction

    // Read set of a lookup at row r
    function void read_set(int len_class, int row);
      int rows;
      int base;
      rows = 1 << rs_rows_log2[index][len_class];
      rd_count = 0;
      for (int step = 0; step < 2; step++) begin
        base = len_class * MAX_ROWS + (row + step) % rows;
        if (step == 1 && !rw_more[len_class * MAX_ROWS + row]) return;
        for (int i = 0; i < 4; i++)
          if (rw_entry[4 * base + i] >= 0) begin
            rd_set[rd_count] = rw_entry[4 * base + i];
            rd_count++;
          end
      end
    endfunction

    // Index rows under one key. A class whose hash needs a third row is doubled up to
    // twice, unless its rows are fixed.
    function string place_index(bit [31:0] try_key);
      int n;
      int limit;
      int rows;
      int row;
      int base;
      bit ok;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        n = wk_base_rows[c];
        limit = rs_force_rows[index][c] != 0 ? n : (n + 2 > MAX_ROWS_LOG2 ? MAX_ROWS_LOG2 : n + 2);
        ok = 0;
        while (!ok) begin
          rows = 1 << n;
          base = c * MAX_ROWS;
          for (int r = 0; r < rows; r++) rw_fill[base + r] = 0;
          for (int l = 0; l < lt_size; l++)
            if (ix_class[l] == c) begin
              ix_home[l] = class_row_fast(c, ix_last8[l], try_key, n);
              rw_fill[base + ix_home[l]]++;
            end
          ok = 1;
          for (int r = 0; r < rows && ok; r++) begin
            if (rw_fill[base + r] > 8) ok = 0;
            else if (rw_fill[base + r] > 4 &&
                     rw_fill[base + r] - 4 + (rw_fill[base + (r + 1) % rows] > 4 ? 4 : rw_fill[base + (r + 1) % rows]) > 4)
              ok = 0;
          end
          if (!ok) begin
            if (n >= limit) return "index rows read for one length class at one position: a hash needs a third row";
            n++;
          end
        end
        rs_rows_log2[index][c] = n;

        // Fill own rows first, then spill into the next row
        for (int r = 0; r < rows; r++) begin
          rw_fill[base + r] = 0;
          rw_more[base + r] = 0;
          for (int i = 0; i < 4; i++) rw_entry[4 * (base + r) + i] = -1;
        end
        for (int pass = 0; pass < 2; pass++)
          for (int l = 0; l < lt_size; l++) begin
            if (ix_class[l] != c) continue;
            if (pass == 1 && ix_row[l] >= 0) continue;
            if (pass == 0) ix_row[l] = -1;
            row = ix_home[l];
            if (pass == 0 && rw_fill[base + row] >= 4) continue;
            if (pass == 1) begin
              rw_more[base + row] = 1;
              row = (row + 1) % rows;
            end
            rw_entry[4 * (base + row) + rw_fill[base + row]] = l;
            rw_fill[base + row]++;
            ix_row[l] = row;
          end
      end
      return "";
    endfunction

    // Examined literals under one key
    function string count_examined(bit [31:0] try_key);
      int s2;
      int best;
      int same;
      int s2_most;
      int long_most;
      int row;
      int home;
      int mask;
      int p0;
      int term;
      int one_byte;
      int examined;
      int l;

      for (int m = 0; m < lt_size; m++)
        if (ix_class[m] >= 2) ix_fp[m] = fingerprint_fast(ix_last8[m], lt_len[lt_base + m] < FP_BYTES ? lt_len[lt_base + m] : FP_BYTES,
                                                      try_key);

      // Sum class-2 groups over lengths
      s2_most = 0;
      if (wk_entries[2] > 0)
        for (int r = 0; r < (1 << rs_rows_log2[index][2]); r++) begin
          this.read_set(2, r);
          s2 = 0;
          for (int length = 4; length < FP_BYTES; length++) begin
            best = 0;
            for (int i = 0; i < rd_count; i++) begin
              l = rd_set[i];
              if (lt_len[lt_base + l] != length) continue;
              same = 0;
              for (int j = 0; j < rd_count; j++)
                if (lt_len[lt_base + rd_set[j]] == length && ix_fp[rd_set[j]] == ix_fp[l]) same++;
              if (same > best) best = same;
            end
            s2 += best;
          end
          rw_s2[r] = s2;
          if (s2 > s2_most) s2_most = s2;
        end

      // Take the largest class-3 group
      long_most = 0;
      if (wk_entries[3] > 0)
        for (int r = 0; r < (1 << rs_rows_log2[index][3]); r++) begin
          this.read_set(3, r);
          for (int i = 0; i < rd_count; i++) begin
            same = 0;
            for (int j = 0; j < rd_count; j++) if (ix_fp[rd_set[j]] == ix_fp[rd_set[i]]) same++;
            if (same > long_most) long_most = same;
          end
        end

      // Join class-1 tails with class 0 and 2
      this.count_tails();
      term = pair_most_value + s2_most;
      if (s2_most > term) term = s2_most;
      if (wk_entries[1] > 0) begin
        mask = (1 << rs_rows_log2[index][2]) - 1;
        for (int m = 0; m < lt_size; m++) begin
          if (ix_class[m] != 1 || ix_group[m] != m) continue;
          p0 = gp_count[m] + sc_pair_count[ix_last8[m][15:0]];
          best = 0;
          // The byte before the tail only flips the low eight bits of the row
          if (wk_entries[2] > 0) begin
            home = int'(index_hash({8'd0, ix_last8[m][23:0]}, 2, try_key));
            for (int b = 0; b < 256; b++) begin
              row = (home ^ b) & mask;
              if (rw_s2[row] > best) best = rw_s2[row];
            end
          end
          if (p0 + best > term) term = p0 + best;
        end
      end
      one_byte = 0;
      for (int b = 0; b < 256; b++) if (sc_byte_run[b] >= 0) one_byte = 1;
      examined = one_byte + term + long_most + approx_most;
      examined_most = examined;
      if (examined > MAX_EXAMINED_PER_POS)
        return $sformatf("literals examined at one position: %0d above %0d", examined, MAX_EXAMINED_PER_POS);
      return "";
    endfunction

    // Key loop
    function string try_keys();
      string message;
      bit [31:0] try_key;
      int grown;
      message = "";
      grown = 0;
      for (int attempt = 0; attempt < KEY_TRIES; attempt++) begin
        try_key = key + KEY_STEP * attempt;
        message = this.place_index(try_key);
        if (message == "") begin
          message = this.count_examined(try_key);

          // Spread class-2 lengths over more rows when they pass too many at once
          if (message != "" && wk_entries[2] > 0 && rs_force_rows[index][2] == 0 && grown < 3 &&
              wk_base_rows[2] < MAX_ROWS_LOG2) begin
            wk_base_rows[2]++;
            grown++;
          end
        end
        if (message == "") message = this.place_words(try_key);
        if (message == "") begin
          used_key = try_key;
          return "";
        end
      end
      return message;
    endfunction

