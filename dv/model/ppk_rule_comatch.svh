// Literals that can match at one end position

  // Co-match table of record runs
  function automatic void ct_clear();
    ct_count_runs = 0;
    ct_bytes.delete();
    ct_edge_other.delete();
    ct_edge_next.delete();
  endfunction

  function automatic int ct_add(int kind, int nocase, int raw_byte, int first, int records);
    int id;
    id = ct_count_runs;
    ct_kind[id] = kind;
    ct_off[id] = ct_bytes.size();
    ct_len[id] = 0;
    ct_nocase[id] = nocase;
    ct_byte[id] = raw_byte;
    ct_first[id] = first;
    ct_records[id] = records;
    ct_edge_head[id] = -1;
    ct_count_runs++;
    return id;
  endfunction

  function automatic void ct_push(int id, int value);
    ct_bytes.push_back(value);
    ct_len[id] = ct_len[id] + 1;
  endfunction

  function automatic int ct_at(int id, int back);
    return ct_bytes[ct_off[id] + ct_len[id] - 1 - back];
  endfunction

  function automatic void ct_edge(int a, int b);
    ct_edge_other.push_back(b);
    ct_edge_next.push_back(ct_edge_head[a]);
    ct_edge_head[a] = ct_edge_other.size() - 1;
    ct_edge_other.push_back(a);
    ct_edge_next.push_back(ct_edge_head[b]);
    ct_edge_head[b] = ct_edge_other.size() - 1;
  endfunction

  // Suffix edit distance on folded bytes. Only the last (shorter + 2) bytes of the
  // longer run can take part in a distance of two or less, so the rest is skipped.
  function automatic int ct_distance(int a, int b);
    int a_len;
    int b_len;
    int cost;
    int best;
    a_len = ct_len[a] < ct_len[b] + 2 ? ct_len[a] : ct_len[b] + 2;
    b_len = ct_len[b] < ct_len[a] + 2 ? ct_len[b] : ct_len[a] + 2;
    for (int i = 0; i <= a_len; i++) cm_dp[i * 70] = i;
    for (int j = 0; j <= b_len; j++) cm_dp[j] = j;
    for (int i = 1; i <= a_len; i++)
      for (int j = 1; j <= b_len; j++) begin
        cost = cm_dp[(i - 1) * 70 + j - 1] + (cm_fold[ct_at(a, i - 1)] != cm_fold[ct_at(b, j - 1)]);
        if (cm_dp[(i - 1) * 70 + j] + 1 < cost) cost = cm_dp[(i - 1) * 70 + j] + 1;
        if (cm_dp[i * 70 + j - 1] + 1 < cost) cost = cm_dp[i * 70 + j - 1] + 1;
        cm_dp[i * 70 + j] = cost;
      end
    best = 1000;
    for (int j = 0; j <= b_len; j++) if (cm_dp[a_len * 70 + j] < best) best = cm_dp[a_len * 70 + j];
    for (int i = 0; i <= a_len; i++) if (cm_dp[i * 70 + b_len] < best) best = cm_dp[i * 70 + b_len];
    return best;
  endfunction

  // Exact run b is a suffix of exact run a
  function automatic bit ct_suffix(int a, int b);
    int x;
    int y;
    if (ct_len[b] > ct_len[a]) return 0;
    for (int j = 0; j < ct_len[b]; j++) begin
      x = ct_at(a, j);
      y = ct_at(b, j);
      if (ct_nocase[a] || ct_nocase[b]) begin
        x = cm_fold[x];
        y = cm_fold[y];
      end
      if (x != y) return 0;
    end
    return 1;
  endfunction

  // One-byte run b on the last byte of exact run a
  function automatic bit ct_byte_ends(int a, int b);
    int last;
    last = ct_at(a, 0);
    if (ct_nocase[a]) return cm_fold[last] == cm_fold[ct_byte[b]];
    return last == ct_byte[b];
  endfunction

  // Co-match edges
  function automatic void ct_build_edges();
    int h;
    int m;
    int slot;
    bit any_byte;
    any_byte = 0;
    for (int i = 0; i < 16384; i++) cm_hash_head[i] = -1;
    for (int b = 0; b < 256; b++) cm_byte_run[b] = -1;
    for (int r = 0; r < ct_count_runs; r++) begin
      if (ct_kind[r] == RUN_BYTE) begin
        cm_byte_run[ct_byte[r]] = r;
        any_byte = 1;
      end
      if (ct_kind[r] != RUN_EXACT) continue;
      h = 0;
      for (int j = 0; j < ct_len[r]; j++) h = (h * 31 + cm_fold[ct_at(r, j)]) & 32'h00FF_FFFF;
      ct_hash[r] = h;
      slot = (h ^ (ct_len[r] * 977)) % 16384;
      cm_hash_next[r] = cm_hash_head[slot];
      cm_hash_head[slot] = r;
    end

    // Link exact suffixes and one-byte runs
    for (int r = 0; r < ct_count_runs; r++) begin
      if (ct_kind[r] != RUN_EXACT) continue;
      h = 0;
      for (int k = 1; k <= ct_len[r]; k++) begin
        h = (h * 31 + cm_fold[ct_at(r, k - 1)]) & 32'h00FF_FFFF;
        if (k < 2) continue;
        slot = (h ^ (k * 977)) % 16384;
        m = cm_hash_head[slot];
        while (m >= 0) begin
          if (m != r && ct_len[m] == k && ct_hash[m] == h && (k < ct_len[r] || m > r) && ct_suffix(r, m))
            ct_edge(r, m);
          m = cm_hash_next[m];
        end
      end
      if (!any_byte) continue;
      if (!ct_nocase[r]) begin
        if (cm_byte_run[ct_at(r, 0)] >= 0) ct_edge(r, cm_byte_run[ct_at(r, 0)]);
        continue;
      end
      for (int b = 0; b < 256; b++)
        if (cm_byte_run[b] >= 0 && cm_fold[b] == cm_fold[ct_at(r, 0)]) ct_edge(r, cm_byte_run[b]);
    end

    // Link approximate runs
    for (int a = 0; a < ct_count_runs; a++) begin
      if (ct_kind[a] != RUN_APPROX) continue;
      for (int r = 0; r < ct_count_runs; r++) begin
        if (ct_kind[r] == RUN_BYTE) ct_edge(a, r);
        else if (ct_kind[r] == RUN_EXACT) begin
          if (cm_fold[ct_at(r, 0)] != cm_fold[ct_at(a, 0)] && cm_fold[ct_at(r, 0)] != cm_fold[ct_at(a, 1)] &&
              cm_fold[ct_at(r, 1)] != cm_fold[ct_at(a, 0)] && cm_fold[ct_at(r, 1)] != cm_fold[ct_at(a, 1)])
            continue;
          if (ct_distance(a, r) <= 1) ct_edge(a, r);
        end else if (r > a && ct_distance(a, r) <= 2) ct_edge(a, r);
      end
    end
  endfunction

  // Rule store words of a record run
  function automatic int record_words_of(int first, int count);
    return count == 0 ? 0 : (first % 2 + count + 1) / 2;
  endfunction

  function automatic bit [63:0] record_columns(int first, int count);
    bit [63:0] columns;
    columns = 0;
    for (int w = first / 2; w <= (first + count - 1) / 2; w++) columns[w % STORE_COLUMNS] = 1'b1;
    return columns;
  endfunction
