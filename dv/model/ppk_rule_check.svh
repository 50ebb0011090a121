// Placement check

    // Two distinct words on one column
    function bit words_clash(int first_a, int last_a, int first_b, int last_b);
      bit clash;
      clash = 0;
      for (int s = first_a; s <= last_a; s++)
        for (int t = first_b; t <= last_b; t++)
          if (s != t && s % STORE_COLUMNS == t % STORE_COLUMNS) clash = 1;
      return clash;
    endfunction

    function bit [63:0] image_entry(int word, int slot);
      return ck_word[word][64 * slot +: 64];
    endfunction

    // Read set from the image
    function void image_read_set(int len_class, int row);
      int rows;
      int word;
      bit [63:0] entry;
      rows = 1 << ck_rows_log2[len_class];
      rd_count = 0;
      for (int step = 0; step < 2; step++) begin
        word = ((row + step) % rows >> ck_columns_log2[len_class]) * STORE_COLUMNS + ck_first_column[len_class] +
               ((row + step) % rows & ((1 << ck_columns_log2[len_class]) - 1));
        if (step == 1 && !ck_word[ck_row_word][0]) return;
        ck_row_word = word;
        for (int i = 0; i < 4; i++) begin
          entry = this.image_entry(word, i);
          if (entry[6:1] == 0) continue;
          ck_set_first[rd_count] = entry[45:32] / 4;
          ck_set_last[rd_count] = (8 * entry[45:32] + entry[6:1]) / 32;
          ck_set_fp[rd_count] = entry[31:8];
          rd_count++;
        end
      end
    endfunction

    // Bank placement of the image, from its bytes alone
    function string check_placement();
      bit [255:0] header;
      bit [255:0] beat;
      bit [63:0] entry;
      bit [63:0] shares;
      bit [63:0] word_columns[2];
      int words;
      int rule_words_image;
      int approx;
      int lines;
      int columns;
      int first_beat;
      int rows;
      int word;
      int id;
      int n;
      int granule;
      int e;
      int other;
      string violation;

      violation = "";
      header = this.image_beat(0);
      if (header[31:0] != 32'h494B_5050 || header[63:32] != IMAGE_VERSION)
        return $sformatf("image header: not version %0d", IMAGE_VERSION);

      // Check the bucket split
      ck_bucket_first[0] = 0;
      for (int c = 1; c < LEN_CLASSES; c++) ck_bucket_first[c] = header[144 + 5 * (c - 1) +: 5];
      ck_bucket_first[LEN_CLASSES] = PREFILTER_BUCKETS;
      for (int c = 0; c < LEN_CLASSES; c++)
        if (ck_bucket_first[c] > ck_bucket_first[c + 1])
          return $sformatf("image header: prefilter buckets of classes 1 to 3 start at %0d, %0d and %0d",
                           ck_bucket_first[1], ck_bucket_first[2], ck_bucket_first[3]);
      for (int c = 0; c < LEN_CLASSES; c++)
        if (header[207 + 16 * c] && ck_bucket_first[c] == ck_bucket_first[c + 1])
          return $sformatf("image header: present class %0d has no prefilter bucket", c);
      if (header[159]) return "image header: reserved bit 159 set";

      words = header[175:160];
      rule_words_image = header[191:176];
      approx = header[143:128];
      first_beat = 193 + 2 * approx;
      if (words > LIT_STORE_WORDS || (words >= STORE_COLUMNS && words % STORE_COLUMNS != 0))
        return $sformatf("literal store words of an image: %0d is neither 64 lines nor below 64", words);
      if (rule_words_image > RULE_STORE_WORDS || (rule_words_image >= STORE_COLUMNS && rule_words_image % STORE_COLUMNS != 0))
        return $sformatf("rule store words of an image: %0d is neither 64 lines nor below 64", rule_words_image);
      lines = words >= STORE_COLUMNS ? words / STORE_COLUMNS : 1;
      columns = words >= STORE_COLUMNS ? STORE_COLUMNS : words;
      for (int w = 0; w < words; w++) ck_word[w] = this.image_beat(first_beat + w);

      // Check 4, shares
      shares = 0;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        ck_present[c] = header[207 + 16 * c];
        ck_rows_log2[c] = header[192 + 16 * c +: 4];
        ck_columns_log2[c] = header[196 + 16 * c +: 3];
        ck_first_column[c] = header[199 + 16 * c +: 6];
        ck_share_mask = 0;
        if (!ck_present[c]) continue;
        if (ck_rows_log2[c] < 1 || ck_rows_log2[c] > MAX_ROWS_LOG2 || ck_columns_log2[c] < 1 ||
            ck_columns_log2[c] > ck_rows_log2[c])
          return $sformatf("placement check 4: class %0d has 2^%0d rows in 2^%0d columns", c, ck_rows_log2[c],
                           ck_columns_log2[c]);
        if (ck_first_column[c] % (1 << ck_columns_log2[c]) != 0 || ck_first_column[c] + (1 << ck_columns_log2[c]) > columns)
          return $sformatf("placement check 4: class %0d share at column %0d is not aligned inside the region", c,
                           ck_first_column[c]);
        if ((1 << (ck_rows_log2[c] - ck_columns_log2[c])) > lines)
          return $sformatf("placement check 4: class %0d needs more than %0d lines", c, lines);
        for (int k = 0; k < (1 << ck_columns_log2[c]); k++) ck_share_mask[ck_first_column[c] + k] = 1'b1;
        if ((shares & ck_share_mask) != 0) return $sformatf("placement check 4: class %0d share overlaps another", c);
        shares |= ck_share_mask;
      end

      // Check 4, literal words outside the shares
      word_columns[0] = 0;
      word_columns[1] = 0;
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (!ck_present[c]) continue;
        rows = 1 << ck_rows_log2[c];
        if (c < 2) continue;
        for (int r = 0; r < rows; r++) begin
          this.image_read_set(c, r);
          for (int i = 0; i < rd_count; i++)
            for (int s = ck_set_first[i]; s <= ck_set_last[i]; s++) begin
              word_columns[c - 2][s % STORE_COLUMNS] = 1'b1;
              if (s >= words && violation == "")
                violation = $sformatf("placement check 4: class %0d row %0d literal past the region", c, r);
              else if (shares[s % STORE_COLUMNS] && violation == "")
                violation = $sformatf("placement check 4: class %0d row %0d literal word %0d in an index column", c, r, s);
            end

          // Checks 1 and 2
          for (int i = 0; i < rd_count; i++)
            for (int j = i + 1; j < rd_count; j++) begin
              if (c == 3 && ck_set_fp[i] != ck_set_fp[j]) continue;
              if (this.words_clash(ck_set_first[i], ck_set_last[i], ck_set_first[j], ck_set_last[j]) && violation == "")
                violation = $sformatf("placement check %0d: class %0d row %0d reads two words of one bank", c - 1, c, r);
            end
        end
      end

      if (violation != "") return violation;

      // Check 4, class-2 and class-3 literal words apart, because a fingerprint collision can
      // bring any class-2 read set to a position together with any class-3 read set
      if ((word_columns[0] & word_columns[1]) != 0)
        return $sformatf("placement check 4: class-2 and class-3 literal words share columns %h",
                         word_columns[0] & word_columns[1]);

      // Check 3, record runs
      ct_clear();
      for (int b = 0; b < 256; b++) begin
        beat = this.image_beat(1 + b / 4);
        entry = beat[64 * (b % 4) +: 64];
        cm_fold[b] = entry[23:16];
      end
      for (int c = 0; c < LEN_CLASSES; c++) begin
        if (!ck_present[c]) continue;
        rows = 1 << ck_rows_log2[c];
        for (int r = 0; r < rows; r++) begin
          word = (r >> ck_columns_log2[c]) * STORE_COLUMNS + ck_first_column[c] + (r & ((1 << ck_columns_log2[c]) - 1));
          for (int i = 0; i < 4; i++) begin
            entry = this.image_entry(word, i);
            if (entry[6:1] == 0) continue;
            n = entry[6:1] + 1;
            id = ct_add(RUN_EXACT, entry[7], 0, entry[60:46], entry[63:61] + 1);
            if (c < 2) begin
              for (int j = n - 1; j >= 0; j--) ct_push(id, entry[8 + 8 * j +: 8]);
            end else begin
              granule = entry[45:32];
              for (int j = 0; j < n; j++) ct_push(id, ck_word[(8 * granule + j) / 32][8 * ((8 * granule + j) % 32) +: 8]);
            end
          end
        end
      end
      for (int b = 0; b < 256; b++) begin
        beat = this.image_beat(1 + b / 4);
        entry = beat[64 * (b % 4) +: 64];
        if (!entry[24]) continue;
        id = ct_add(RUN_BYTE, 0, b, entry[47:32], entry[51:48]);
        ct_push(id, b);
      end
      for (int a = 0; a < approx; a++) begin
        beat = this.image_beat(193 + 2 * a + 1);
        id = ct_add(RUN_APPROX, beat[6], 0, beat[31:16], beat[35:32]);
        n = beat[5:0] + 1;
        beat = this.image_beat(193 + 2 * a);
        for (int j = 0; j < n; j++) ct_push(id, beat[8 * j +: 8]);
      end
      ct_build_edges();
      for (int r = 0; r < ct_count_runs; r++) begin
        if (ct_first[r] + ct_records[r] > 2 * rule_words_image)
          return $sformatf("placement check 3: records of %s past the rule region", this.run_name(r));
        ct_columns[r] = record_columns(ct_first[r], ct_records[r]);
      end
      for (int r = 0; r < ct_count_runs; r++)
        for (e = ct_edge_head[r]; e >= 0; e = ct_edge_next[e]) begin
          other = ct_edge_other[e];
          if (other > r && (ct_columns[r] & ct_columns[other]) != 0 && violation == "")
            violation = $sformatf("placement check 3: records of %s and %s share a bank", this.run_name(r),
                                  this.run_name(other));
        end
      return violation;
    endfunction
