// Prefilter and image writer

    // Split the 16 buckets between the bucket groups present. Every split that gives each
    // present group a bucket is tried, from the most buckets on the lowest group down, and
    // the first with the least expected firing is kept. There are at most 5,005 of them.
    function void split_buckets();
      int present[BUCKET_GROUPS];
      int counts[BUCKET_GROUPS];
      int groups;
      int i;
      real total;
      real best;

      // Count the literals of each group
      for (int g = 0; g < BUCKET_GROUPS; g++) begin
        sc_group_literals[g] = 0;
        sc_group_count[g] = 0;
      end
      for (int l = 0; l < lt_size; l++) begin
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        sc_group_literals[bucket_group_of(lt_len[lt_base + l])]++;
      end
      groups = 0;
      for (int g = 0; g < BUCKET_GROUPS; g++) begin
        if (sc_group_literals[g] == 0) continue;
        present[groups] = g;
        groups++;
        for (int b = 1; b <= PREFILTER_BUCKETS; b++)
          sc_group_firing[g][b] = group_firing(sc_group_literals[g], g, b);
      end

      // Try the splits in falling order
      if (groups > 0) begin
        for (int j = 0; j < groups; j++) counts[j] = 1;
        counts[0] = PREFILTER_BUCKETS - groups + 1;
        best = -1.0;
        i = 0;
        while (i >= 0) begin
          total = 0.0;
          for (int j = 0; j < groups; j++) total += sc_group_firing[present[j]][counts[j]];
          if (best < 0.0 || total < best) begin
            best = total;
            for (int j = 0; j < groups; j++) sc_group_count[present[j]] = counts[j];
          end
          i = groups - 2;
          while (i >= 0 && counts[i] == 1) i--;
          if (i >= 0) begin
            counts[i]--;
            counts[i + 1] = counts[groups - 1] + 1;
            for (int j = i + 2; j < groups; j++) counts[j] = 1;
          end
        end
      end

      // Lay the groups out in order
      sc_group_first[0] = 0;
      for (int g = 0; g < BUCKET_GROUPS; g++) sc_group_first[g + 1] = sc_group_first[g] + sc_group_count[g];
      for (int c = 0; c < LEN_CLASSES; c++) sc_bucket_first[c] = sc_group_first[class_first_group(c)];
      sc_bucket_first[LEN_CLASSES] = PREFILTER_BUCKETS;
    endfunction

    // Put each literal into the bucket of its group that its pairs add the fewest new
    // entries to, then set every tested bit that no pair of the bucket uses
    function void build_prefilter();
      int n;
      int off;
      int pairs;
      int low;
      int high;
      int best;
      int best_added;
      int added;

      this.split_buckets();
      for (int k = 0; k < PREFILTER_BUCKETS; k++) begin
        sc_bucket_len_min[k] = 1000;
        sc_bucket_literals[k] = 0;
      end
      for (int i = 0; i < 256; i++) sc_pair_used[i] = 0;

      // Place the literals in order
      for (int l = 0; l < lt_size; l++) begin
        sc_lit_bucket[l] = -1;
        if (lt_kind[lt_base + l] == KIND_APPROX || lt_len[lt_base + l] < 2) continue;
        n = lt_len[lt_base + l];
        off = lt_off[lt_base + l];
        pairs = n - 1 < FP_BYTES ? n - 1 : FP_BYTES;
        for (int d = 0; d < pairs; d++)
          sc_pair[d] = pair_index(rs_fold_table[index][lt_bytes[off + n - 2 - d]],
                                  rs_fold_table[index][lt_bytes[off + n - 1 - d]]);
        low = sc_group_first[bucket_group_of(n)];
        high = sc_group_first[bucket_group_of(n) + 1];
        best = -1;
        best_added = 0;
        for (int k = low; k < high; k++) begin
          added = 0;
          for (int d = 0; d < pairs; d++) if (!sc_pair_used[sc_pair[d]][8 * k + 7 - d]) added++;
          if (best < 0 || added < best_added ||
              (added == best_added && sc_bucket_literals[k] < sc_bucket_literals[best])) begin
            best = k;
            best_added = added;
          end
        end
        sc_lit_bucket[l] = best;
        sc_bucket_literals[best]++;
        if (n < sc_bucket_len_min[best]) sc_bucket_len_min[best] = n;
        for (int d = 0; d < pairs; d++) sc_pair_used[sc_pair[d]][8 * best + 7 - d] = 1'b1;
      end

      // Write the entries
      for (int i = 0; i < 256; i++) begin
        sc_prefilter[i] = 0;
        for (int k = 0; k < PREFILTER_BUCKETS; k++)
          for (int d = 0; d < FP_BYTES; d++)
            if (d <= sc_bucket_len_min[k] - 2 && !sc_pair_used[i][8 * k + 7 - d]) sc_prefilter[i][8 * k + 7 - d] = 1'b1;
      end
    endfunction

    // Prefilter bucket of a literal in the last build
    function int bucket_of(int l);
      return sc_lit_bucket[l];
    endfunction

    // First prefilter bucket of a length class from the header, 16 for c = 4
    function int first_bucket(int len_class);
      bit [255:0] header;
      if (len_class == 0) return 0;
      if (len_class == LEN_CLASSES) return PREFILTER_BUCKETS;
      header = this.image_beat(0);
      return int'(header[144 + 5 * (len_class - 1) +: 5]);
    endfunction

    function void put_beat(bit [255:0] beat);
      ppk_bytes data;
      int first;
      data = image;
      data.reserve(data.length + 32);
      first = data.base + data.length;
      for (int i = 0; i < 32; i++) ppk_byte_arena[first + i] = beat[8 * i +: 8];
      data.length += 32;
    endfunction

    function bit [63:0] entry_of(int l, bit more);
      bit [63:0] entry;
      int n;
      int off;
      n = lt_len[lt_base + l];
      off = lt_off[lt_base + l];
      entry = 0;
      entry[0] = more;
      entry[6:1] = n - 1;
      entry[7] = lt_kind[lt_base + l] == KIND_NOCASE;
      if (ix_class[l] < 2) begin
        for (int j = 0; j < n; j++) entry[8 + 8 * j +: 8] = lt_bytes[off + n - 1 - j];
      end else begin
        entry[31:8] = ix_fp[l];
        entry[45:32] = ix_granule[l];
      end
      entry[60:46] = sc_lit_first_rec[l];
      entry[63:61] = sc_lit_nrec[l] - 1;
      return entry;
    endfunction

    // Take the lesser of the depth and within bounds on the component's end, 0 for none
    function int end_limit(int comp);
      int limit;
      limit = 0;
      if (cc_depth[comp] != 0) limit = cc_offset[comp] + cc_depth[comp];
      if (cc_within[comp] != 0 && (limit == 0 || cc_within[comp] < limit)) limit = cc_within[comp];
      return limit;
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
      int word;
      int byte_index;
      int l;

      beats = 1 + 64 + 128 + 2 * approx_count + lit_word_count + rule_word_count;
      data = new();
      data.reserve(32 * beats);
      image = data;

      // Write the header
      beat = 0;
      beat[31:0] = 32'h494B_5050;
      beat[63:32] = IMAGE_VERSION;
      beat[95:64] = used_key;
      beat[111:96] = exact_count;
      beat[127:112] = cr_size;
      beat[143:128] = approx_count;
      for (int c = 1; c < LEN_CLASSES; c++) beat[144 + 5 * (c - 1) +: 5] = sc_bucket_first[c];
      beat[175:160] = lit_word_count;
      beat[191:176] = rule_word_count;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        beat[192 + 16 * c +: 4] = rs_rows_log2[index][c];
        beat[196 + 16 * c +: 3] = rs_columns_log2[index][c];
        beat[199 + 16 * c +: 6] = fault_share_column >= 0 ? fault_share_column : rs_first_column[index][c];
        beat[207 + 16 * c] = 1'b1;
      end
      this.put_beat(beat);

      // Write the decoder table
      for (int b = 0; b < 256; b += 4) begin
        beat = 0;
        for (int j = 0; j < 4; j++) begin
          beat[64 * j +: 16] = rs_class_table[index][b + j];
          beat[64 * j + 16 +: 8] = rs_fold_table[index][b + j];
          if (sc_byte_run[b + j] >= 0) begin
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
      for (int m = 0; m < lt_size; m++) begin
        if (lt_kind[lt_base + m] != KIND_APPROX) continue;
        beat = 0;
        for (int j = 0; j < lt_len[lt_base + m]; j++) beat[8 * j +: 8] = lt_bytes[lt_off[lt_base + m] + j];
        this.put_beat(beat);
        beat = 0;
        beat[5:0] = lt_len[lt_base + m] - 1;
        beat[6] = lt_nocase[lt_base + m];
        beat[31:16] = sc_lit_first_rec[m];
        beat[35:32] = sc_lit_nrec[m];
        this.put_beat(beat);
      end

      // Write the literal region
      for (int w = 0; w < lit_word_count; w++) lw_word[w] = 0;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (wk_entries[c] == 0) continue;
        for (int r = 0; r < (1 << rs_rows_log2[index][c]); r++) begin
          word = this.row_word(c, r);
          for (int i = 0; i < 4; i++) begin
            l = rw_entry[4 * (c * MAX_ROWS + r) + i];
            if (l >= 0) lw_word[word][64 * i +: 64] = this.entry_of(l, rw_more[c * MAX_ROWS + r]);
            else lw_word[word][64 * i] = rw_more[c * MAX_ROWS + r];
          end
        end
      end
      for (int m = 0; m < lt_size; m++) begin
        if (ix_class[m] < 2) continue;
        for (int j = 0; j < lt_len[lt_base + m]; j++) begin
          byte_index = 8 * ix_granule[m] + j;
          lw_word[byte_index / 32][8 * (byte_index % 32) +: 8] = lt_bytes[lt_off[lt_base + m] + j];
        end
      end
      for (int w = 0; w < lit_word_count; w++) this.put_beat(lw_word[w]);

      // Write the rule store words
      for (int w = 0; w < rule_word_count; w++) begin
        beat = 0;
        for (int half = 0; half < 2; half++) begin
          comp = sc_rec_comp[2 * w + half];
          if (comp < 0) continue;
          rule = cc_rule[comp];
          k = cc_k[comp];
          rec = 0;
          rec[11:0] = cr_id[cr_base + rule];
          rec[15:12] = k;
          rec[16] = k == cr_count[cr_base + rule] - 1;
          if (k > 0) begin
            rec[20:19] = cc_form[comp];
            rec[32:21] = cc_gap_min[comp];
            rec[44:33] = cc_gap_max[comp];
            rec[48:45] = cc_class_id[comp];
            rec[49] = cc_class_en[comp];
          end
          if (!rec[16]) begin
            next_comp = comp + 1;
            lit = cc_lit[next_comp];
            rec[51:50] = cc_form[next_comp];
            rec[64:52] = cc_gap_max[next_comp] + lt_len[lt_base + lit] + (lt_kind[lt_base + lit] == KIND_APPROX ? 1 : 0);
            rec[101:98] = cc_class_id[next_comp];
            rec[102] = cc_class_en[next_comp];
            rec[114:103] = cc_gap_min[next_comp];
            rec[126:115] = cc_gap_max[next_comp] - cc_gap_min[next_comp];
          end
          rec[80:65] = cc_offset[comp];
          rec[97:81] = this.end_limit(comp);
          beat[128 * half +: 128] = rec;
        end
        this.put_beat(beat);
      end
    endfunction
