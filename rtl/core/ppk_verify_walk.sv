// Verifier index walk

module ppk_verify_walk
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidates with their index rows
    input  logic                                            in_valid,
    output logic                                            in_ready,
    input  ppk_verify_lookup_t                              in_meta,
    input  logic               [INDEX_REQS-1:0][WORD_W-1:0] in_data,

    // Items with their hit lists, one a cycle
    output logic             out_valid,
    input  logic             out_ready,
    output ppk_verify_hits_t out_item
);

  localparam int unsigned ROW_ENTRIES = INDEX_ENTRIES_PER_ROW;
  localparam int unsigned ENTRY_W = WORD_W / ROW_ENTRIES;
  localparam int unsigned RANK_W = INDEX_HIT_W;

  typedef struct packed {
    logic        nocase;
    logic [5:0]  len_m1;
    logic [13:0] granule;
    logic [14:0] fanout_rec;
    logic [2:0]  fanout_cnt_m1;
  } entry_t;

  // Index rows and candidate fields, copied out of the ports for the loops below
  logic             [INDEX_HITS*ENTRY_W-1:0]             row_bits;
  logic             [       LEN_CLASSES-1:0]             fired;
  logic             [          FP_COUNT-1:0][  FP_W-1:0] fp;
  logic             [                   2:0][       7:0] raw;
  logic             [                   2:0][       7:0] folded;

  // Entries that pass, with their place among the passing ones
  logic             [        INDEX_HITS-1:0]             hits;
  logic             [        INDEX_HITS-1:0][RANK_W-1:0] rank;
  logic             [            RANK_W-1:0]             total;
  entry_t           [        INDEX_HITS-1:0]             entries;

  // Candidate being walked
  logic                                                  valid_q;
  ppk_verify_head_t                                      head_q;
  logic             [             REC_W-1:0]             fanout_rec_q;
  logic             [      FANOUT_CNT_W-1:0]             fanout_cnt_q;
  logic             [         LIT_LEN_W-1:0]             lit_len_q;
  logic             [                   2:0]             len_mask_q;
  logic             [        INDEX_HITS-1:0]             hits_q;
  logic             [        INDEX_HITS-1:0][RANK_W-1:0] rank_q;
  logic             [            RANK_W-1:0]             total_q;
  entry_t           [        INDEX_HITS-1:0]             entries_q;
  logic             [            RANK_W-1:0]             group_q;
  logic                                                  solo;
  logic                                                  done;
  logic                                                  load;

  assign row_bits = in_data;
  assign fired = in_meta.fired;
  assign fp = in_meta.fp;
  assign raw = in_meta.raw;
  assign folded = in_meta.folded;

  // Compare every entry with the tail or fingerprint of its own class
  // Entry slot i is in row read i / 4, whose class is its read index mod 4, so the second
  // row of a class is read index class + 4.
  always_comb begin
    entry_t                           kept;
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the more flag of a class's first entry is read, and it is not kept
    ppk_index_entry_t                 entry;
    ppk_index_entry_t                 head_entry;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                             use_entry;
    logic             [     2:0][7:0] tail;
    logic             [FP_W-1:0]      fp_mid;
    int                               length_class;
    for (int hit = 0; hit < INDEX_HITS; hit++) begin
      length_class = (hit / ROW_ENTRIES) % LEN_CLASSES;
      entry = row_bits[ENTRY_W*hit+:ENTRY_W];
      head_entry = row_bits[ENTRY_W*ROW_ENTRIES*length_class+:ENTRY_W];
      tail = entry.nocase ? folded : raw;
      fp_mid = fp[2'(entry.len_m1[1:0]+2'd1)];
      use_entry = fired[length_class] && ((hit < LEN_CLASSES * ROW_ENTRIES) || head_entry.more);
      if (length_class == LEN_CLASS_2) begin
        use_entry = use_entry && (entry.len_m1 == 6'd1) && (entry.tail[7:0] == tail[0]) &&
                    (entry.tail[15:8] == tail[1]);
      end else if (length_class == LEN_CLASS_3) begin
        use_entry = use_entry && (entry.len_m1 == 6'd2) && (entry.tail[7:0] == tail[0]) &&
                    (entry.tail[15:8] == tail[1]) && (entry.tail[23:16] == tail[2]);
      end else if (length_class == LEN_CLASS_MID) begin
        use_entry = use_entry && (entry.len_m1 >= 6'd3) && (entry.len_m1 <= 6'd6) &&
                    (entry.tail == fp_mid);
      end else begin
        use_entry = use_entry && (entry.len_m1 >= 6'd7) && (entry.tail == fp[FP_COUNT-1]);
      end
      hits[hit] = use_entry;
      kept.nocase = entry.nocase;
      kept.len_m1 = entry.len_m1;
      kept.granule = entry.granule;
      kept.fanout_rec = entry.fanout_rec;
      kept.fanout_cnt_m1 = entry.fanout_cnt_m1;
      entries[hit] = kept;
    end
  end

  // Rank the hits, by rows of four so that the count is a short chain
  always_comb begin
    logic [INDEX_REQS-1:0][RANK_W-1:0] row_count;
    logic [RANK_W-1:0] row_start;
    logic [RANK_W-1:0] running;
    for (int req = 0; req < INDEX_REQS; req++) begin
      row_count[req] = '0;
      for (int slot = 0; slot < ROW_ENTRIES; slot++) begin
        row_count[req] = row_count[req] + RANK_W'(hits[req*ROW_ENTRIES+slot]);
      end
    end
    row_start = '0;
    for (int req = 0; req < INDEX_REQS; req++) begin
      running = row_start;
      for (int slot = 0; slot < ROW_ENTRIES; slot++) begin
        rank[req*ROW_ENTRIES+slot] = running;
        running = running + RANK_W'(hits[req*ROW_ENTRIES+slot]);
      end
      row_start = row_start + row_count[req];
    end
    total = row_start;
  end

  // Hold one candidate and emit up to six hits of it a cycle
  assign solo = !head_q.prefilter || (total_q == '0);
  assign done = solo || ((group_q + RANK_W'(ITEM_LITERALS)) >= total_q);
  assign load = !valid_q || (out_ready && done);
  assign in_ready = load;
  assign out_valid = valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      group_q <= '0;
    end else if (load) begin
      valid_q <= in_valid;
      group_q <= '0;
    end else if (out_ready) begin
      group_q <= group_q + RANK_W'(ITEM_LITERALS);
    end
  end

  always_ff @(posedge clk) begin
    if (load && in_valid) begin
      head_q       <= in_meta.head;
      fanout_rec_q <= in_meta.fanout_rec;
      fanout_cnt_q <= in_meta.fanout_cnt;
      lit_len_q    <= in_meta.lit_len;
      len_mask_q   <= in_meta.len_mask;
      hits_q       <= hits;
      rank_q       <= rank;
      total_q      <= total;
      entries_q    <= entries;
    end
  end

  // Pick the hits of this group, or the candidate itself when it has none
  always_comb begin
    entry_t                              entry;
    logic                                found;
    logic            [       RANK_W-1:0] place;
    ppk_verify_hit_t                     value;
    logic            [ITEM_LITERALS-1:0] present;
    ppk_verify_hit_t [ITEM_LITERALS-1:0] list;
    for (int slot = 0; slot < ITEM_LITERALS; slot++) begin
      place = group_q + RANK_W'(slot);
      entry = '0;
      found = 1'b0;
      for (int hit = 0; hit < INDEX_HITS; hit++) begin
        if (hits_q[hit] && (rank_q[hit] == place)) begin
          entry = entry | entries_q[hit];
          found = 1'b1;
        end
      end
      value = '0;
      if (solo) begin
        value.direct   = !head_q.prefilter;
        value.last     = 1'b1;
        value.lit_len  = lit_len_q;
        value.len_mask = len_mask_q;
        value.rec      = fanout_rec_q;
        value.cnt      = fanout_cnt_q;
        present[slot]  = (slot == 0);
      end else begin
        value.lookup = 1'b1;
        value.last = (place == total_q - 1'b1);
        value.nocase = entry.nocase;
        value.long_literal = (entry.len_m1 >= 6'd3);
        value.offset = entry.granule[1:0];
        value.word = LIT_ADDR_W'(entry.granule >> 2);
        value.span = 2'((7'({entry.granule[1:0], 3'b000}) + 7'(entry.len_m1)) >> 5);
        value.lit_len = LIT_LEN_W'(entry.len_m1) + 1'b1;
        value.len_mask = 3'b010;
        value.rec = REC_W'(entry.fanout_rec);
        value.cnt = FANOUT_CNT_W'(entry.fanout_cnt_m1) + 1'b1;
        present[slot] = found;
      end
      list[slot] = value;
    end
    out_item.head = head_q;
    out_item.present = present;
    out_item.hit = list;
  end

endmodule
