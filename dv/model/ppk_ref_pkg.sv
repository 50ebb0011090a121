// Reference model of the scan engine

package ppk_ref_pkg;
  import ppk_rule_pkg::*;

  typedef struct packed {
    int unsigned rule;
    int unsigned end_offset;
  } ppk_ref_match_t;

  // Completion status flags
  localparam int FLAG_MALFORMED = 0;
  localparam int FLAG_DMA_ERROR = 1;
  localparam int FLAG_GAP = 2;
  localparam int FLAG_OVERLAP = 3;
  localparam int FLAG_OVERLAP_MISMATCH = 4;
  localparam int FLAG_STATE_RESET = 5;
  localparam int FLAG_RETRIGGER = 6;
  localparam int FLAG_OVERFLOW = 7;
  localparam int FLAG_MATCH_LIMIT = 8;
  localparam int FLAG_BUDGET = 9;
  localparam int FLAG_CTX_ERROR = 10;
  localparam int FLAG_STATE_LOSS = 11;
  localparam int FLAG_RESULT_ERROR = 12;

  localparam longint MAX_RULE_SPAN = 66560;
  localparam int TAIL_BYTES = 64;

  // Match lists live here for the same reason as the byte arena
  bit [63:0] ppk_match_arena[$];

  // Scratch of ppk_ref_find
  int fx_raw[$];
  int fx_fold[$];
  int fx_hit_lit[$];
  int fx_hit_end[$];
  int fx_hit_mask[$];
  int fx_group_end[$];
  int fx_group_mask[$];
  int fx_lit_first[MAX_LITERALS + MAX_APPROX];
  int fx_lit_count[MAX_LITERALS + MAX_APPROX];
  int fx_lit_fill[MAX_LITERALS + MAX_APPROX];
  int fx_last_head[256];
  int fx_last_next[MAX_LITERALS + MAX_APPROX];
  int fx_fail_base[16];
  int fx_fail[$];
  int fx_previous[$];
  int fx_current[$];
  bit [63:0] fx_found[$];

  class ppk_ref_job_result;
    bit [15:0] expected_flags;
    bit [15:0] dont_care_flags;
    longint scan_lo;
    longint scan_hi;
    int unsigned overlap_mismatch;
    int unsigned stream_offset;
    int unsigned length;
    int unsigned capacity;
    bit aborted;
    bit restarts;
    bit flow_start;
    bit flow_end;
    bit ctx_error;
    bit saved_valid;
    int unsigned saved_slot;
    int unsigned saved_epoch;
    bit entries_possible;
    bit loss_uncertain;
    int match_base;
    int match_count;
    int match_capacity;

    function new();
      expected_flags = 0;
      dont_care_flags = 0;
      scan_lo = 0;
      scan_hi = 0;
      overlap_mismatch = 0;
      stream_offset = 0;
      length = 0;
      capacity = 32'hFFFF_FFFF;
      aborted = 0;
      restarts = 0;
      flow_start = 0;
      flow_end = 0;
      ctx_error = 0;
      saved_valid = 0;
      saved_slot = 0;
      saved_epoch = 0;
      entries_possible = 0;
      loss_uncertain = 0;
      match_base = 0;
      match_count = 0;
      match_capacity = 0;
    endfunction

    function int num_matches();
      return match_count;
    endfunction

    function ppk_ref_match_t get_match(int i);
      return ppk_match_arena[match_base + i];
    endfunction

    function void clear_matches();
      match_count = 0;
    endfunction

    function void add_match(ppk_ref_match_t m);
      int new_base;
      if (match_count == match_capacity) begin
        if (match_base + match_capacity == ppk_match_arena.size() && match_capacity > 0) begin
          for (int i = 0; i < match_capacity; i++) ppk_match_arena.push_back(0);
          match_capacity = 2 * match_capacity;
        end else begin
          new_base = ppk_match_arena.size();
          for (int i = 0; i < match_count + 16; i++) ppk_match_arena.push_back(0);
          for (int i = 0; i < match_count; i++) ppk_match_arena[new_base + i] = ppk_match_arena[match_base + i];
          match_base = new_base;
          match_capacity = match_count + 16;
        end
      end
      ppk_match_arena[match_base + match_count] = m;
      match_count++;
    endfunction
  endclass

  class ppk_ref_flow;
    bit valid;
    int unsigned slot;
    int unsigned epoch;
    longint next_offset;
    ppk_bytes history;
    longint history_base;
    longint restart_point;
    longint reset_point;
    bit loss_valid;
    longint loss_offset;
    longint loss_last;
    bit loss_maybe;
    longint maybe_offset;

    function new();
      history = new();
      this.invalidate();
    endfunction

    // INVALIDATE, a new generation or a FLOW_END job
    function void invalidate();
      ppk_bytes data;
      valid = 0;
      slot = 0;
      epoch = 0;
      next_offset = 0;
      data = history;
      data.clear();
      history_base = 0;
      restart_point = 0;
      reset_point = 0;
      loss_valid = 0;
      loss_offset = 0;
      loss_last = 0;
      loss_maybe = 0;
      maybe_offset = 0;
    endfunction

    function void restart(longint offset);
      ppk_bytes data;
      data = history;
      data.clear();
      history_base = offset;
      next_offset = offset;
      restart_point = offset;
      reset_point = offset;
      loss_valid = 0;
      loss_maybe = 0;
    endfunction
  endclass

  function automatic bit [7:0] ppk_ref_pair_index(bit [7:0] previous, bit [7:0] current);
    return pair_index(previous, current);
  endfunction

  function automatic int ppk_ref_index_row(bit [31:0] value, int len_class, bit [31:0] key, int rows_log2);
    return index_hash(value, len_class, key) & ((1 << rows_log2) - 1);
  endfunction

  // Next prefilter state of all 16 buckets, bucket k in bits [8k+7:8k]
  function automatic bit [127:0] ppk_ref_prefilter_next(ppk_ruleset rs, bit [127:0] state, byte unsigned previous_folded,
                                                       byte unsigned folded);
    bit [127:0] entry;
    bit [127:0] next_state;
    entry = rs.prefilter_entry(pair_index(previous_folded, folded));
    for (int k = 0; k < 16; k++) next_state[8 * k +: 8] = (state[8 * k +: 8] << 1) | entry[8 * k +: 8];
    return next_state;
  endfunction

  // Buckets that fire at this byte, from the state before it
  function automatic bit [15:0] ppk_ref_prefilter_fire(ppk_ruleset rs, bit [127:0] state, byte unsigned previous_folded,
                                                      byte unsigned folded);
    bit [127:0] next_state;
    bit [15:0] fire;
    next_state = ppk_ref_prefilter_next(rs, state, previous_folded, folded);
    for (int k = 0; k < 16; k++) fire[k] = !next_state[8 * k + 7];
    return fire;
  endfunction

  // Distance at most one between region bytes [start, start + count) and literal l
  function automatic bit within_one(int start, int count, int literal_offset, int literal_length, bit nocase);
    int i;
    int mismatches;
    int value;
    if (count == literal_length) begin
      mismatches = 0;
      for (i = 0; i < count && mismatches < 2; i++) begin
        value = nocase ? fx_fold[start + i] : fx_raw[start + i];
        if (value != lt_bytes[literal_offset + i]) mismatches++;
      end
      return mismatches < 2;
    end
    if (count == literal_length - 1) begin
      i = 0;
      while (i < count && (nocase ? fx_fold[start + i] : fx_raw[start + i]) == lt_bytes[literal_offset + i]) i++;
      for (; i < count; i++) begin
        value = nocase ? fx_fold[start + i] : fx_raw[start + i];
        if (value != lt_bytes[literal_offset + i + 1]) return 0;
      end
      return 1;
    end
    if (count == literal_length + 1) begin
      i = 0;
      while (i < literal_length && (nocase ? fx_fold[start + i] : fx_raw[start + i]) == lt_bytes[literal_offset + i]) i++;
      for (; i < literal_length; i++) begin
        value = nocase ? fx_fold[start + i + 1] : fx_raw[start + i + 1];
        if (value != lt_bytes[literal_offset + i]) return 0;
      end
      return 1;
    end
    return 0;
  endfunction

  // Latest region position at or before x whose byte lacks the class, or -1
  function automatic int last_fail(ppk_ruleset rs, int class_id, int x, int region);
    int previous;
    bit [15:0] bits;
    if (fx_fail_base[class_id] < 0) begin
      fx_fail_base[class_id] = fx_fail.size();
      previous = -1;
      for (int i = 0; i < region; i++) begin
        bits = rs_class_table[rs.index][fx_raw[i]];
        if (!bits[class_id]) previous = i;
        fx_fail.push_back(previous);
      end
    end
    return fx_fail[fx_fail_base[class_id] + x];
  endfunction

  // Any entry of a sorted list within [low, high]
  function automatic bit any_between(int low, int high);
    int left;
    int right;
    int middle;
    if (low > high || fx_previous.size() == 0) return 0;
    left = 0;
    right = fx_previous.size();
    while (left < right) begin
      middle = (left + right) / 2;
      if (fx_previous[middle] < low) left = middle + 1;
      else right = middle;
    end
    return left < fx_previous.size() && fx_previous[left] <= high;
  endfunction

  function automatic bit anchors_hold(int comp, longint start_offset, longint end_offset);
    if (start_offset < cc_offset[comp]) return 0;
    if (cc_depth[comp] != 0 && end_offset > cc_offset[comp] + cc_depth[comp] - 1) return 0;
    if (cc_within[comp] != 0 && end_offset > cc_within[comp] - 1) return 0;
    return 1;
  endfunction

  // Brute force over a byte history, no factoring and no counters. Matches
  // with end offsets in [lo, hi) are appended to out in end-offset order.
  // It also sets out.entries_possible when a non-last component ends there.
  function automatic void ppk_ref_find(ppk_ruleset rs, ppk_bytes history, longint history_base,
                                       longint reset_point, longint lo, longint hi,
                                       ppk_ref_job_result out);
    longint region_start;
    longint base;
    int region;
    int lit_count;
    int lit;
    int kind;
    int length;
    int offset;
    int count;
    int start;
    int end_index;
    int mask;
    int comp;
    int first_comp;
    int comps;
    int rule_id;
    int low;
    int high;
    int fail;
    int i;
    int j;
    int k;
    int h;
    int r;
    int option;
    int lo_index;
    bit ok;
    bit any;
    int value;
    int last;
    bit [63:0] key;
    ppk_ref_match_t m;

    if (hi <= lo) return;
    base = history_base;
    region_start = lo - rs.max_span;
    if (region_start < base) region_start = base;
    region = int'(hi - region_start);
    lo_index = int'(lo - region_start);
    if (hi > base + history.size()) $fatal(1, "ppk_ref_find: range past the history");

    // Load the region
    fx_raw.delete();
    fx_fold.delete();
    for (i = 0; i < region; i++) begin
      value = history.get(int'(region_start - base) + i);
      fx_raw.push_back(value);
      fx_fold.push_back(rs_fold_table[rs.index][value]);
    end
    for (i = 0; i < 16; i++) fx_fail_base[i] = -1;
    fx_fail.delete();

    // Find every literal end in the region
    lit_count = rs.lt_size;
    for (i = 0; i < 256; i++) fx_last_head[i] = -1;
    for (lit = lit_count - 1; lit >= 0; lit--) begin
      fx_lit_count[lit] = 0;
      if (lt_kind[rs.lt_base + lit] == KIND_APPROX) continue;
      last = lt_bytes[lt_off[rs.lt_base + lit] + lt_len[rs.lt_base + lit] - 1];
      last = rs_fold_table[rs.index][last];
      fx_last_next[lit] = fx_last_head[last];
      fx_last_head[last] = lit;
    end
    fx_hit_lit.delete();
    fx_hit_end.delete();
    fx_hit_mask.delete();
    for (i = 0; i < region; i++) begin
      lit = fx_last_head[fx_fold[i]];
      while (lit >= 0) begin
        kind = lt_kind[rs.lt_base + lit];
        length = lt_len[rs.lt_base + lit];
        offset = lt_off[rs.lt_base + lit];
        start = i - length + 1;
        ok = start >= 0;
        for (j = 0; j < length && ok; j++) begin
          value = kind == KIND_NOCASE ? fx_fold[start + j] : fx_raw[start + j];
          if (value != lt_bytes[offset + j]) ok = 0;
        end
        if (ok) begin
          fx_hit_lit.push_back(lit);
          fx_hit_end.push_back(i);
          fx_hit_mask.push_back(2);
          fx_lit_count[lit]++;
        end
        lit = fx_last_next[lit];
      end
      for (lit = 0; lit < lit_count; lit++) begin
        if (lt_kind[rs.lt_base + lit] != KIND_APPROX) continue;
        length = lt_len[rs.lt_base + lit];
        offset = lt_off[rs.lt_base + lit];
        mask = 0;
        for (option = 0; option < 3; option++) begin
          count = length - 1 + option;
          start = i - count + 1;
          if (start >= 0 && within_one(start, count, offset, length, lt_nocase[rs.lt_base + lit])) mask |= 1 << option;
        end
        if (mask != 0) begin
          fx_hit_lit.push_back(lit);
          fx_hit_end.push_back(i);
          fx_hit_mask.push_back(mask);
          fx_lit_count[lit]++;
        end
      end
    end

    // Group the ends by literal, keeping position order
    count = 0;
    for (lit = 0; lit < lit_count; lit++) begin
      fx_lit_first[lit] = count;
      fx_lit_fill[lit] = count;
      count += fx_lit_count[lit];
    end
    fx_group_end.delete();
    fx_group_mask.delete();
    for (i = 0; i < count; i++) begin
      fx_group_end.push_back(0);
      fx_group_mask.push_back(0);
    end
    for (i = 0; i < fx_hit_lit.size(); i++) begin
      lit = fx_hit_lit[i];
      fx_group_end[fx_lit_fill[lit]] = fx_hit_end[i];
      fx_group_mask[fx_lit_fill[lit]] = fx_hit_mask[i];
      fx_lit_fill[lit]++;
    end

    // Chain the components of each rule
    fx_found.delete();
    for (r = 0; r < rs.cr_size; r++) begin
      rule_id = cr_id[rs.cr_base + r];
      first_comp = cr_first[rs.cr_base + r];
      comps = cr_count[rs.cr_base + r];

      // Note whether a tracker entry can be made in the scanned range
      for (k = 0; k < comps - 1; k++) begin
        lit = cc_lit[first_comp + k];
        for (h = 0; h < fx_lit_count[lit]; h++)
          if (fx_group_end[fx_lit_first[lit] + h] >= lo_index) out.entries_possible = 1;
      end
      lit = cc_lit[first_comp + comps - 1];
      if (fx_lit_count[lit] == 0 || fx_group_end[fx_lit_first[lit] + fx_lit_count[lit] - 1] < lo_index) continue;

      fx_previous.delete();
      for (k = 0; k < comps; k++) begin
        comp = first_comp + k;
        lit = cc_lit[comp];
        length = lt_len[rs.lt_base + lit];
        fx_current.delete();
        for (h = 0; h < fx_lit_count[lit]; h++) begin
          end_index = fx_group_end[fx_lit_first[lit] + h];
          mask = fx_group_mask[fx_lit_first[lit] + h];
          if (region_start + end_index < reset_point) continue;
          any = 0;
          for (option = 0; option < 3 && !any; option++) begin
            if (!mask[option]) continue;
            start = end_index - (length - 1 + option) + 1;
            if (start < 0) continue;
            if (!anchors_hold(comp, region_start + start, region_start + end_index)) continue;
            if (k == 0) begin
              any = 1;
            end else begin
              high = start - 1 - cc_gap_min[comp];
              low = start - 1 - cc_gap_max[comp];
              if (cc_class_en[comp] && start >= 1) begin
                fail = last_fail(rs, cc_class_id[comp], start - 1, region);
                if (fail > low) low = fail;
              end
              any = any_between(low, high);
            end
          end
          if (any) fx_current.push_back(end_index);
        end
        fx_previous.delete();
        for (i = 0; i < fx_current.size(); i++) fx_previous.push_back(fx_current[i]);
        if (fx_previous.size() == 0) break;
      end
      for (i = 0; i < fx_previous.size(); i++) begin
        if (fx_previous[i] < lo_index) continue;
        key = {32'(region_start + fx_previous[i]), 32'(rule_id)};
        fx_found.push_back(key);
      end
    end

    // Sort by end offset, then rule
    for (i = 1; i < fx_found.size(); i++) begin
      key = fx_found[i];
      j = i - 1;
      while (j >= 0 && fx_found[j] > key) begin
        fx_found[j + 1] = fx_found[j];
        j--;
      end
      fx_found[j + 1] = key;
    end
    for (i = 0; i < fx_found.size(); i++) begin
      key = fx_found[i];
      m.rule = key[31:0];
      m.end_offset = key[63:32];
      out.add_match(m);
    end
  endfunction

  // Apply one job to a flow and return what a clean completion must contain
  function automatic ppk_ref_job_result ppk_ref_run_job(ppk_ruleset rs, ppk_ref_flow flow, int unsigned stream_offset,
                                                        ppk_bytes payload, bit flow_start, bit flow_end,
                                                        int unsigned slot, int unsigned epoch, int unsigned scanned,
                                                        bit ctx_error);
    ppk_ref_job_result result;
    ppk_bytes history;
    ppk_bytes scratch;
    longint offset;
    longint job_end;
    longint next;
    longint tail_start;
    longint scan_lo;
    longint keep_from;
    int length;
    int trimmed;
    int available;
    int count;
    int mismatches;
    bit restarted;
    bit stopped;
    bit [15:0] expected;
    bit [15:0] dont_care;

    result = new();
    length = payload.size();
    offset = stream_offset;
    job_end = offset + length;
    result.stream_offset = stream_offset;
    result.length = length;
    result.flow_start = flow_start;
    result.flow_end = flow_end;
    result.ctx_error = ctx_error;
    expected = 0;
    dont_care = 0;
    dont_care[FLAG_MATCH_LIMIT] = 1;
    dont_care[FLAG_RESULT_ERROR] = 1;

    // Scan from empty state and leave the flow as it was after a context read error
    if (ctx_error) begin
      expected[FLAG_CTX_ERROR] = 1;
      count = scanned < length ? scanned : length;
      result.aborted = count < length;
      scratch = new();
      scratch.append(payload, 0, count);
      result.scan_lo = stream_offset;
      result.scan_hi = offset + count;
      ppk_ref_find(rs, scratch, stream_offset, stream_offset, stream_offset, result.scan_hi, result);
      result.restarts = 1;
      result.saved_valid = flow.valid;
      result.saved_slot = flow.slot;
      result.saved_epoch = flow.epoch;
      if (result.aborted) begin
        dont_care[FLAG_DMA_ERROR] = 1;
        dont_care[FLAG_BUDGET] = 1;
      end
      if (result.entries_possible) begin
        dont_care[FLAG_OVERFLOW] = 1;
        if (rs.has_counter) dont_care[FLAG_RETRIGGER] = 1;
      end
      result.expected_flags = expected & ~dont_care;
      result.dont_care_flags = dont_care;
      return result;
    end

    // Handle the context as dispatch does
    restarted = 0;
    if (flow_start || !flow.valid) begin
      flow.restart(offset);
      restarted = 1;
    end else begin
      if (flow.slot != slot || flow.epoch != epoch) expected[FLAG_STATE_RESET] = 1;
      if (offset > flow.next_offset) begin
        expected[FLAG_GAP] = 1;
        flow.restart(offset);
        restarted = 1;
      end
    end
    next = flow.next_offset;
    history = flow.history;

    // Trim the overlap and count differing bytes within the tail
    trimmed = 0;
    mismatches = 0;
    if (offset < next) begin
      expected[FLAG_OVERLAP] = 1;
      trimmed = (next - offset) < length ? int'(next - offset) : length;
      tail_start = next - TAIL_BYTES;
      if (tail_start < flow.restart_point) tail_start = flow.restart_point;
      if (tail_start < flow.history_base) tail_start = flow.history_base;
      for (int i = 0; i < trimmed; i++)
        if (offset + i >= tail_start && int'(payload.get(i)) != int'(history.get(int'(offset + i - flow.history_base))))
          mismatches++;
      if (mismatches > 0) expected[FLAG_OVERLAP_MISMATCH] = 1;
    end
    result.overlap_mismatch = mismatches > 65535 ? 65535 : mismatches;
    scan_lo = offset + trimmed;
    if (expected[FLAG_STATE_RESET]) flow.reset_point = scan_lo;

    // Loss from earlier jobs
    if (!restarted && flow.loss_valid && offset < flow.loss_offset + MAX_RULE_SPAN) expected[FLAG_STATE_LOSS] = 1;
    if (!restarted && flow.loss_valid && offset >= flow.loss_offset + MAX_RULE_SPAN &&
        offset < flow.loss_last + MAX_RULE_SPAN)
      dont_care[FLAG_STATE_LOSS] = 1;
    if (!restarted && flow.loss_maybe && offset < flow.maybe_offset + MAX_RULE_SPAN) begin
      dont_care[FLAG_STATE_LOSS] = 1;
      result.loss_uncertain = 1;
    end

    // Scan the bytes the engine reports
    available = length - trimmed;
    count = scanned < available ? scanned : available;
    result.aborted = count < available;

    // Let a stopped job leave out differing trimmed bytes that it never read. A job wholly
    // inside the overlap shows its stop only by a scanned count below all ones.
    stopped = result.aborted || (available == 0 && scanned != 32'hFFFF_FFFF);
    if (stopped && mismatches > 0) dont_care[FLAG_OVERLAP_MISMATCH] = 1;
    history.append(payload, trimmed, count);
    result.scan_lo = scan_lo;
    result.scan_hi = scan_lo + count;
    ppk_ref_find(rs, history, flow.history_base, flow.reset_point, result.scan_lo, result.scan_hi, result);
    if (available > 0) flow.next_offset = scan_lo + count;

    // Flags the model cannot predict
    if (result.aborted || available == 0) begin
      dont_care[FLAG_DMA_ERROR] = 1;
      dont_care[FLAG_BUDGET] = 1;
    end
    if (result.entries_possible) begin
      dont_care[FLAG_OVERFLOW] = 1;
      if (rs.has_counter) dont_care[FLAG_RETRIGGER] = 1;
    end

    // Save the context
    if (result.aborted) begin
      flow.loss_valid = 1;
      flow.loss_offset = scan_lo + count - 1;
      flow.loss_last = job_end - 1;
    end
    if (result.entries_possible) begin
      flow.loss_maybe = 1;
      flow.maybe_offset = job_end - 1;
    end
    flow.valid = 1;
    flow.slot = slot;
    flow.epoch = epoch;
    keep_from = flow.next_offset - MAX_RULE_SPAN;
    if (keep_from > flow.history_base) begin
      history.drop_front(int'(keep_from - flow.history_base));
      flow.history_base = keep_from;
    end
    if (flow_end) flow.invalidate();
    result.restarts = restarted;
    result.saved_valid = flow.valid;
    result.saved_slot = flow.slot;
    result.saved_epoch = flow.epoch;
    result.expected_flags = expected & ~dont_care;
    result.dont_care_flags = dont_care;
    return result;
  endfunction

endpackage
