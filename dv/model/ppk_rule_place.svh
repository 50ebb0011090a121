// Literal region placement

    // New word run
    function int new_word_run(int len_class, int row);
      int run;
      run = wr_count;
      wr_count++;
      wr_class[run] = len_class;
      wr_head[run] = -1;
      wr_granules[run] = 0;
      wr_conf_head[run] = -1;
      wr_degree[run] = 0;
      return run;
    endfunction

    function void add_to_run(int run, int l);
      int previous;
      int next;
      previous = -1;
      next = wr_head[run];
      while (next >= 0 && lt_len[lt_base + next] >= lt_len[lt_base + l]) begin
        previous = next;
        next = ix_run_next[next];
      end
      ix_run_next[l] = next;
      if (previous < 0) wr_head[run] = l;
      else ix_run_next[previous] = l;
      ix_word_run[l] = run;
      wr_granules[run] += this.granules_of(l);
    endfunction

    function void add_conflict(int a, int b);
      if (a == b) return;
      wr_conf_other.push_back(b);
      wr_conf_next.push_back(wr_conf_head[a]);
      wr_conf_head[a] = wr_conf_other.size() - 1;
      wr_conf_other.push_back(a);
      wr_conf_next.push_back(wr_conf_head[b]);
      wr_conf_head[b] = wr_conf_other.size() - 1;
      wr_degree[a]++;
      wr_degree[b]++;
    endfunction

    // Word runs and their conflicts
    function void form_word_runs();
      int l;
      int run;
      int base;
      int rows;
      int seen;
      wr_count = 0;
      wr_conf_other.delete();
      wr_conf_next.delete();
      for (int m = 0; m < lt_size; m++) ix_word_run[m] = -1;
      if (wk_entries[3] > 0) begin
        for (int m = 0; m < lt_size; m++) if (ix_class[m] == 3) ix_key[m] = ix_last8[m];
        this.group_by_key(3);
      end
      for (int c = 2; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        rows = 1 << rs_rows_log2[index][c];
        for (int r = 0; r < rows; r++) begin
          run = -1;
          for (int step = 0; step < 2; step++) begin
            base = c * MAX_ROWS + (r + step) % rows;
            for (int i = 0; i < 4; i++) begin
              l = rw_entry[4 * base + i];
              if (l < 0 || ix_home[l] != r || ix_word_run[l] >= 0) continue;
              if (c == 2) begin
                if (run < 0) run = this.new_word_run(c, r);
                this.add_to_run(run, l);
              end else begin
                run = this.new_word_run(c, r);
                for (int m = gp_member_head[ix_group[l]]; m >= 0; m = gp_member_next[m]) this.add_to_run(run, m);
              end
            end
          end
        end
      end

      for (int c = 2; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        rows = 1 << rs_rows_log2[index][c];
        for (int r = 0; r < rows; r++) begin
          this.read_set(c, r);
          for (int i = 0; i < rd_count; i++)
            for (int j = i + 1; j < rd_count; j++) begin
              if (ix_word_run[rd_set[i]] == ix_word_run[rd_set[j]]) continue;
              if (c == 3 && ix_fp[rd_set[i]] != ix_fp[rd_set[j]]) continue;
              seen = 0;
              for (int e = wr_conf_head[ix_word_run[rd_set[i]]]; e >= 0 && !seen; e = wr_conf_next[e])
                if (wr_conf_other[e] == ix_word_run[rd_set[j]]) seen = 1;
              if (!seen) this.add_conflict(ix_word_run[rd_set[i]], ix_word_run[rd_set[j]]);
            end
        end
      end
    endfunction

    // Conflicting run on one column
    function bit stream_clash(int run, int first, int last, int width);
      int other;
      int other_first;
      int other_last;
      bit clash;
      clash = 0;
      for (int e = wr_conf_head[run]; e >= 0 && !clash; e = wr_conf_next[e]) begin
        other = wr_conf_other[e];
        if (wr_start[other] < 0) continue;
        other_first = wr_start[other] / 4;
        other_last = (wr_start[other] + wr_granules[other] - 1) / 4;
        for (int s = first; s <= last; s++)
          for (int t = other_first; t <= other_last; t++)
            if (s != t && s % width == t % width) clash = 1;
      end
      return clash;
    endfunction

    // Pack one class's word range. A run stays within one line, so that its words are
    // consecutive region words. Returns 0, 1 on overflow or 2 on a bank conflict.
    function int pack_class(int len_class, int width, int lines, int mode);
      int g;
      int run;
      int first;
      int last;
      int tries;
      bit placed;
      if (width == 0) return 0;
      g = 0;
      for (int i = 0; i < wr_count; i++) begin
        run = mode == 2 ? wr_order[i] : i;
        if (wr_class[run] != len_class) continue;
        if (mode > 0 && (g % 4 + wr_granules[run] + 3) / 4 > (wr_granules[run] + 3) / 4) g = 4 * (g / 4 + 1);
        tries = 0;
        placed = 0;
        while (!placed) begin
          first = g / 4;
          last = (g + wr_granules[run] - 1) / 4;
          if (last >= width * lines) return 1;
          if (first / width != last / width) begin
            g = 4 * width * (first / width + 1);
          end else if (this.stream_clash(run, first, last, width)) begin
            g = 4 * (first + 1);
            tries++;
            if (tries > width + 4) return 2;
          end else begin
            wr_start[run] = g;
            g += wr_granules[run];
            placed = 1;
          end
        end
      end
      return 0;
    endfunction

    function void order_word_runs();
      int position;
      int count;
      position = 0;
      for (int d = 64; d >= 0; d--)
        for (int run = 0; run < wr_count; run++)
          if ((wr_degree[run] > 64 ? 64 : wr_degree[run]) == d) begin
            wr_order[position] = run;
            position++;
          end
    endfunction

    // Region word of stream word s
    function int range_word(int s, int first, int width);
      return (s / width) * STORE_COLUMNS + first + s % width;
    endfunction

    // Worst literal store words at one position
    function int count_lit_words();
      int most2;
      int most3;
      int words;
      most2 = 0;
      most3 = 0;
      if (wk_entries[2] > 0)
        for (int r = 0; r < (1 << rs_rows_log2[index][2]); r++) begin
          this.read_set(2, r);
          for (int length = 4; length < FP_BYTES; length++) begin
            gl_count[length - 4] = 0;
            for (int i = 0; i < rd_count; i++) begin
              bit fresh;
              if (lt_len[lt_base + rd_set[i]] != length) continue;
              fresh = 1;
              for (int j = 0; j < i; j++)
                if (lt_len[lt_base + rd_set[j]] == length && ix_fp[rd_set[j]] == ix_fp[rd_set[i]]) fresh = 0;
              if (fresh) begin
                gl_rep[8 * (length - 4) + gl_count[length - 4]] = rd_set[i];
                gl_count[length - 4]++;
              end
            end
          end
          for (int a = 0; a < (gl_count[0] > 0 ? gl_count[0] : 1); a++)
            for (int b = 0; b < (gl_count[1] > 0 ? gl_count[1] : 1); b++)
              for (int c = 0; c < (gl_count[2] > 0 ? gl_count[2] : 1); c++)
                for (int d = 0; d < (gl_count[3] > 0 ? gl_count[3] : 1); d++) begin
                  gl_pick[0] = gl_count[0] > 0 ? gl_rep[a] : -1;
                  gl_pick[1] = gl_count[1] > 0 ? gl_rep[8 + b] : -1;
                  gl_pick[2] = gl_count[2] > 0 ? gl_rep[16 + c] : -1;
                  gl_pick[3] = gl_count[3] > 0 ? gl_rep[24 + d] : -1;
                  words = this.words_of_picks(4);
                  if (words > most2) most2 = words;
                end
        end
      if (wk_entries[3] > 0)
        for (int r = 0; r < (1 << rs_rows_log2[index][3]); r++) begin
          this.read_set(3, r);
          for (int i = 0; i < rd_count; i++) begin
            gl_pick[0] = rd_set[i];
            words = this.words_of_picks(1);
            if (words > most3) most3 = words;
          end
        end
      return most2 + most3;
    endfunction

    // Distinct words of the picked groups
    function int words_of_picks(int picks);
      int count;
      int l;
      int word;
      bit fresh;
      count = 0;
      for (int i = 0; i < rd_count; i++) begin
        l = rd_set[i];
        fresh = 0;
        for (int p = 0; p < picks; p++)
          if (gl_pick[p] >= 0 && ix_fp[gl_pick[p]] == ix_fp[l] &&
              (picks == 1 || lt_len[lt_base + gl_pick[p]] == lt_len[lt_base + l]))
            fresh = 1;
        if (!fresh) continue;
        for (word = ix_granule[l] / 4; word <= (8 * ix_granule[l] + lt_len[lt_base + l] - 1) / 32; word++) begin
          fresh = 1;
          for (int k = 0; k < count; k++) if (gl_words[k] == word) fresh = 0;
          if (fresh) begin
            gl_words[count] = word;
            count++;
          end
        end
      end
      return count;
    endfunction

    // Literal granules
    function void set_granules(int width2, int width3, int first2, int first3);
      int g;
      int l;
      int width;
      int first;
      for (int run = 0; run < wr_count; run++) begin
        width = wr_class[run] == 2 ? width2 : width3;
        first = wr_class[run] == 2 ? first2 : first3;
        g = wr_start[run];
        l = wr_head[run];
        while (l >= 0) begin
          ix_granule[l] = 4 * this.range_word(g / 4, first, width) + g % 4;
          g += this.granules_of(l);
          l = ix_run_next[l];
        end
      end
    endfunction

    // Index shares, largest first
    function int lay_shares(int lines);
      int lines_log2;
      int b;
      int total;
      lines_log2 = 0;
      while ((2 << lines_log2) <= lines) lines_log2++;
      total = 0;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        b = rs_rows_log2[index][c] - lines_log2;
        if (b < 1) b = 1;
        if (b > rs_rows_log2[index][c]) b = rs_rows_log2[index][c];
        if (b > 6) return STORE_COLUMNS + 1;
        rs_columns_log2[index][c] = b;
        total += 1 << b;
      end
      total = 0;
      for (int b2 = 6; b2 >= 1; b2--)
        for (int c = 0; c < LEN_CLASSES; c++)
          if (wk_entries[c] > 0 && rs_columns_log2[index][c] == b2) begin
            rs_first_column[index][c] = total;
            total += 1 << b2;
          end
      return total;
    endfunction

    // Literal region under one key
    function string place_words(bit [31:0] try_key);
      int granules2;
      int granules3;
      int set2;
      int set3;
      int run_words;
      int shares;
      int width2;
      int width3;
      int spare;
      int status2;
      int status3;
      int words;
      int columns_at_most;
      bit trying;
      bit placed;
      string message;

      this.form_word_runs();
      this.order_word_runs();
      granules2 = 0;
      granules3 = 0;
      for (int run = 0; run < wr_count; run++)
        if (wr_class[run] == 2) granules2 += wr_granules[run];
        else granules3 += wr_granules[run];

      // Size the widest read set
      set2 = 0;
      set3 = 0;
      for (int c = 2; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        for (int r = 0; r < (1 << rs_rows_log2[index][c]); r++) begin
          this.read_set(c, r);
          for (int i = 0; i < rd_count; i++) begin
            run_words = 0;
            for (int j = 0; j < rd_count; j++) begin
              bit fresh;
              if (c == 3 && ix_fp[rd_set[j]] != ix_fp[rd_set[i]]) continue;
              fresh = 1;
              for (int k = 0; k < j; k++)
                if (ix_word_run[rd_set[k]] == ix_word_run[rd_set[j]] && (c == 2 || ix_fp[rd_set[k]] == ix_fp[rd_set[i]]))
                  fresh = 0;
              if (fresh) run_words += (wr_granules[ix_word_run[rd_set[j]]] + 3) / 4;
            end
            if (c == 2 && run_words > set2) set2 = run_words;
            if (c == 3 && run_words > set3) set3 = run_words;
          end
        end
      end

      message = "";
      columns_at_most = 0;
      placed = 0;
      for (int lines = 1; lines <= MAX_LIT_LINES && !placed; lines++) begin
        shares = this.lay_shares(lines);
        width2 = granules2 == 0 ? 0 : (granules2 + 4 * lines - 1) / (4 * lines);
        width3 = granules3 == 0 ? 0 : (granules3 + 4 * lines - 1) / (4 * lines);
        if (granules2 > 0 && width2 < set2) width2 = set2;
        if (granules3 > 0 && width3 < set3) width3 = set3;
        if (lines == MAX_LIT_LINES) columns_at_most = shares + width2 + width3;
        spare = STORE_COLUMNS - shares - width2 - width3;
        if (spare < 0) continue;
        for (int mode = 0; mode < 3 && !placed; mode++) begin
          trying = 1;
          while (trying) begin
            for (int run = 0; run < wr_count; run++) wr_start[run] = -1;
            status2 = this.pack_class(2, width2, lines, mode);
            status3 = this.pack_class(3, width3, lines, mode);
            if (status2 == 0 && status3 == 0) begin
              this.set_granules(width2, width3, shares, shares + width2);
              words = this.count_lit_words();
              if (words <= MAX_LIT_WORDS_PER_POS) begin
                lit_words_most = words;
                lit_word_count = lines == 1 ? shares + width2 + width3 : STORE_COLUMNS * lines;
                lit_line_count = lit_word_count == 0 ? 0 : lines;
                placed = 1;
              end else begin
                message = $sformatf("literal store words read at one position: %0d above %0d", words,
                                    MAX_LIT_WORDS_PER_POS);
              end
              trying = 0;
            end else begin
              if (status2 == 2 || status3 == 2)
                message = $sformatf("literal store banks at one position: the read sets of class %0d cannot take distinct banks",
                                    status2 == 2 ? 2 : 3);
              if (spare <= 0) begin
                trying = 0;
              end else begin
                if (status2 != 0) width2++;
                else width3++;
                spare--;
              end
            end
          end
        end
      end
      if (placed) return "";
      if (message != "") return message;
      return $sformatf("literal store words of an image: %0d above %0d (%0d columns at %0d lines)",
                       STORE_COLUMNS * columns_at_most, LIT_STORE_WORDS, columns_at_most, MAX_LIT_LINES);
    endfunction
