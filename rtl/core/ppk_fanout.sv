// Component record fanout of one lane

module ppk_fanout
  import ppk_pkg::*;
#(
    parameter int unsigned FANOUT_PORTS = 6,
    parameter int unsigned PAIR = 2,
    localparam int unsigned RETIRE_W = $clog2(3 * PAIR + 1)
) (
    input logic clk,
    input logic rst_n,

    // Detected literals in position order, up to PAIR a cycle
    input  logic                                      in_valid,
    output logic                                      in_ready,
    input  logic [PAIR-1:0]                           in_present,
    input  logic [PAIR-1:0][             TAG_W-1:0] in_tag,
    input  logic [PAIR-1:0][             POS_W-1:0] in_pos,
    input  logic [PAIR-1:0][       RULE_ADDR_W-1:0] in_rule_base,
    input  logic [PAIR-1:0][             REC_W-1:0] in_rec,
    input  logic [PAIR-1:0][      FANOUT_CNT_W-1:0] in_cnt,
    input  logic [PAIR-1:0][         LIT_LEN_W-1:0] in_lit_len,
    input  logic [PAIR-1:0][                   2:0] in_len_mask,
    input  logic [PAIR-1:0]                           in_has_records,
    input  logic [PAIR-1:0]                           in_last,

    // Rule store ports
    output logic [FANOUT_PORTS-1:0]                  rule_req_valid,
    output logic [FANOUT_PORTS-1:0][RULE_ADDR_W-1:0] rule_req_addr,
    output logic [FANOUT_PORTS-1:0][STORE_BANKS-1:0] rule_req_bank,
    input  logic [FANOUT_PORTS-1:0]                  rule_req_grant,
    input  logic [FANOUT_PORTS-1:0][     WORD_W-1:0] rule_resp_data,

    // Events to the tracker
    output logic       [EVENTS_PER_CYCLE-1:0] fanout_track_event_valid,
    input  logic                              track_fanout_event_ready,
    output ppk_event_t [EVENTS_PER_CYCLE-1:0] fanout_track_event,

    // Items done, with their last events taken
    output logic [RETIRE_W-1:0] fanout_lane_retire,
    output logic [         2:0] fanout_csr_events,
    output logic                fanout_idle
);

  localparam int unsigned RECS_PER_WORD = 2;
  localparam int unsigned REC_BITS = WORD_W / RECS_PER_WORD;
  localparam int unsigned WORDS = FANOUT_MAX / RECS_PER_WORD + 1;
  localparam int unsigned REQS = FANOUT_WORDS;
  localparam int unsigned WINDOW_LITERALS = 3 * PAIR;
  localparam int unsigned SUM_W = $clog2(WINDOW_LITERALS * FANOUT_MAX + 1);
  localparam int unsigned REC_INDEX_W = $clog2(FANOUT_MAX);

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [POS_W-1:0]     pos;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0]           len_mask;
    logic                 last;
  } head_t;

  typedef struct packed {
    logic                    present;
    head_t                   head;
    logic                    odd;
    logic [FANOUT_CNT_W-1:0] cnt;
  } item_t;

  typedef struct packed {
    logic                                present;
    head_t                               head;
    logic [FANOUT_CNT_W-1:0]             cnt;
    logic [FANOUT_CNT_W-1:0]             sent;
    logic [FANOUT_MAX-1:0][REC_BITS-1:0] recs;
  } literal_t;

  // Placed reads of both literals
  logic                                     word_valid        [PAIR][WORDS];
  logic       [RULE_ADDR_W-1:0]             word_addr         [PAIR][WORDS];
  logic       [STORE_BANKS-1:0]             word_bank         [PAIR][WORDS];
  item_t      [  PAIR-1:0]                  place_meta;
  logic       [  REQS-1:0]                  place_req_valid;
  logic       [  REQS-1:0][RULE_ADDR_W-1:0] place_req_addr;
  logic       [  REQS-1:0][STORE_BANKS-1:0] place_req_bank;
  logic                                     place_valid_q;
  item_t      [  PAIR-1:0]                  place_meta_q;
  logic       [  REQS-1:0]                  place_req_valid_q;
  logic       [  REQS-1:0][RULE_ADDR_W-1:0] place_req_addr_q;
  logic       [  REQS-1:0][STORE_BANKS-1:0] place_req_bank_q;

  // Read step
  logic                                     read_in_ready;
  logic                                     read_out_valid;
  logic                                     read_out_ready;
  item_t      [  PAIR-1:0]                  read_out_meta;
  logic       [  REQS-1:0][     WORD_W-1:0] read_out_data;
  logic                                     read_idle;

  // Event window: two pairs in registers and the read step's head
  logic       [       1:0]                  pair_valid_q;
  literal_t   [       1:0][       PAIR-1:0] pair_q;
  logic       [       1:0]                  next_pair_valid;
  literal_t   [       1:0][       PAIR-1:0] next_pair;
  literal_t   [  PAIR-1:0]                  head_literal;
  logic                                     use_head;
  literal_t   [WINDOW_LITERALS-1:0]                  window;
  logic       [WINDOW_LITERALS-1:0]                  same;
  logic       [WINDOW_LITERALS-1:0][      SUM_W-1:0] earlier;
  logic       [WINDOW_LITERALS-1:0][      SUM_W-1:0] reach;
  literal_t   [WINDOW_LITERALS-1:0]                  updated;
  logic       [WINDOW_LITERALS-1:0][WINDOW_LITERALS-1:0] same_end;
  ppk_event_t [EVENTS_PER_CYCLE-1:0]        beat_event;
  logic       [EVENTS_PER_CYCLE-1:0]        beat_event_valid;
  logic       [  RETIRE_W-1:0]              beat_retire;
  logic                                     beat_any;

  // Output beat
  logic                                     beat_valid_q;
  ppk_event_t [EVENTS_PER_CYCLE-1:0]        beat_event_q;
  logic       [EVENTS_PER_CYCLE-1:0]        beat_event_valid_q;
  logic       [  RETIRE_W-1:0]              beat_retire_q;
  logic                                     beat_taken;
  logic                                     beat_load;
  logic                                     advance;

  // Place the words holding records rec to rec + cnt - 1 of each literal
  // Each literal's fields are copied to locals first, because Icarus takes no
  // variable index into a packed port or into a member of an array element. The first
  // literal's words take reads 0 up and the second's reads 5 down, which the compare keeps
  // within six, so that every word has a fixed read.
  always_comb begin
    logic [FANOUT_CNT_W-1:0] cnt_used;
    logic [RULE_ADDR_W-1:0] first_word;
    logic [FANOUT_CNT_W:0] span;
    logic [REC_W-1:0] rec;
    logic [FANOUT_CNT_W-1:0] cnt;
    logic [RULE_ADDR_W-1:0] addr;
    item_t item;
    for (int slot = 0; slot < PAIR; slot++) begin
      rec = in_rec[slot];
      cnt = in_cnt[slot];
      cnt_used = '0;
      if (in_present[slot] && in_has_records[slot]) begin
        cnt_used = (cnt > FANOUT_CNT_W'(FANOUT_MAX)) ? FANOUT_CNT_W'(FANOUT_MAX) : cnt;
      end
      first_word = in_rule_base[slot] + RULE_ADDR_W'(rec >> 1);
      span = (FANOUT_CNT_W + 1)'(rec[0]) + (FANOUT_CNT_W + 1)'(cnt_used);
      for (int word = 0; word < WORDS; word++) begin
        addr = first_word + RULE_ADDR_W'(word);
        word_valid[slot][word] = (cnt_used != '0) &&
                                 ((FANOUT_CNT_W + 1)'(RECS_PER_WORD * word) < span);
        word_addr[slot][word] = addr;
        word_bank[slot][word] = STORE_BANKS'(1) << store_bank(addr);
      end
      item.present = in_present[slot];
      item.head.tag = in_tag[slot];
      item.head.pos = in_pos[slot];
      item.head.lit_len = in_lit_len[slot];
      item.head.len_mask = in_len_mask[slot];
      item.head.last = in_last[slot];
      item.odd = rec[0];
      item.cnt = cnt_used;
      place_meta[slot] = item;
    end
    place_req_valid = '0;
    place_req_addr = '0;
    place_req_bank = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (word_valid[0][word]) begin
        place_req_valid[word] = 1'b1;
        place_req_addr[word] = word_addr[0][word];
        place_req_bank[word] = word_bank[0][word];
      end
      if (word_valid[1][word]) begin
        place_req_valid[REQS-1-word] = 1'b1;
        place_req_addr[REQS-1-word] = word_addr[1][word];
        place_req_bank[REQS-1-word] = word_bank[1][word];
      end
    end
  end

  // Register the placed reads ahead of the read queues
  assign in_ready = !place_valid_q || read_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else if (in_ready) begin
      place_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      place_meta_q      <= place_meta;
      place_req_valid_q <= place_req_valid;
      place_req_addr_q  <= place_req_addr;
      place_req_bank_q  <= place_req_bank;
    end
  end

  ppk_verify_read #(
      .PORTS  (FANOUT_PORTS),
      .REQS   (REQS),
      .META_W ($bits(item_t) * PAIR),
      .ADDR_W (RULE_ADDR_W),
      .ENTRIES(FANOUT_WORDS)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (place_valid_q),
      .in_ready      (read_in_ready),
      .in_meta       (place_meta_q),
      .in_req_valid  (place_req_valid_q),
      .in_req_addr   (place_req_addr_q),
      .in_req_bank   (place_req_bank_q),
      .port_req_valid(rule_req_valid),
      .port_req_addr (rule_req_addr),
      .port_req_bank (rule_req_bank),
      .port_req_grant(rule_req_grant),
      .port_resp_data(rule_resp_data),
      .out_valid     (read_out_valid),
      .out_ready     (read_out_ready),
      .out_meta      (read_out_meta),
      .out_data      (read_out_data),
      .idle          (read_idle)
  );

  // Line up the head pair's records, first record at index 0
  always_comb begin
    logic     [2*WORDS-1:0][REC_BITS-1:0] words;
    item_t                                meta;
    literal_t                             value;
    logic     [       WORD_W-1:0]         word_value;
    logic     [FANOUT_MAX-1:0][REC_BITS-1:0] recs;
    for (int slot = 0; slot < PAIR; slot++) begin
      for (int word = 0; word < WORDS; word++) begin
        word_value = (slot == 0) ? read_out_data[word] : read_out_data[REQS-1-word];
        words[2*word] = word_value[REC_BITS-1:0];
        words[2*word+1] = word_value[WORD_W-1:REC_BITS];
      end
      meta = read_out_meta[slot];
      value.present = read_out_valid && meta.present;
      value.head = meta.head;
      value.cnt = meta.cnt;
      value.sent = '0;
      for (int rec = 0; rec < FANOUT_MAX; rec++) begin
        recs[rec] = meta.odd ? words[rec+1] : words[rec];
      end
      value.recs = recs;
      head_literal[slot] = value;
    end
  end

  // Look at the head only behind two full pairs, so it never skips a register
  assign use_head = (pair_valid_q == 2'b11) && read_out_valid;

  always_comb begin
    literal_t value;
    for (int slot = 0; slot < PAIR; slot++) begin
      value = pair_q[0][slot];
      value.present = pair_valid_q[0] && value.present;
      window[slot] = value;
      value = pair_q[1][slot];
      value.present = pair_valid_q[1] && value.present;
      window[PAIR+slot] = value;
      value = head_literal[slot];
      value.present = use_head && value.present;
      window[2*PAIR+slot] = value;
    end
  end

  // Compare the tag and position of every two literals of the window, beside the search for
  // the first, so that the group is an AND-OR of the first one-hot and these compares
  always_comb begin
    // Whole-record copies, so only the tag and position are read
    /* verilator lint_off UNUSEDSIGNAL */
    literal_t                   value;
    literal_t                   other;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WINDOW_LITERALS-1:0] end_row;
    for (int index = 0; index < WINDOW_LITERALS; index++) begin
      value = window[index];
      for (int source = 0; source < WINDOW_LITERALS; source++) begin
        other = window[source];
        end_row[source] = (value.head.tag == other.head.tag) && (value.head.pos == other.head.pos);
      end
      same_end[index] = end_row;
    end
  end

  // Take the next four records of the oldest end position in the window
  // A beat never mixes positions, because the tracker takes one position a cycle.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag and position of the first literal pick the group
    head_t                  first;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   found;
    logic [WINDOW_LITERALS-1:0] first_pick;
    logic [WINDOW_LITERALS-1:0] end_row;
    logic [SUM_W-1:0]       left;
    logic [SUM_W-1:0]       total;
    logic [SUM_W-1:0]       start;
    logic [SUM_W-1:0]       reach_end;
    logic [REC_INDEX_W-1:0] rec_index;
    ppk_event_t             track_event;
    literal_t               value;
    logic                   member;
    logic [FANOUT_MAX-1:0][REC_BITS-1:0] recs;
    first = '0;
    found = 1'b0;
    first_pick = '0;
    for (int index = 0; index < WINDOW_LITERALS; index++) begin
      value = window[index];
      if (value.present && !found) begin
        first = value.head;
        found = 1'b1;
        first_pick[index] = 1'b1;
      end
    end
    beat_any = found;
    total = '0;
    beat_retire = '0;
    for (int index = 0; index < WINDOW_LITERALS; index++) begin
      value = window[index];
      end_row = same_end[index];
      member = value.present && ((end_row & first_pick) != '0);
      left = member ? SUM_W'(value.cnt - value.sent) : '0;
      start = total;
      total = total + left;
      same[index] = member;
      earlier[index] = start;
      reach[index] = total;
      beat_retire = beat_retire + RETIRE_W'(member && (total <= SUM_W'(EVENTS_PER_CYCLE)) &&
                                            value.head.last);
      if (member && (total <= SUM_W'(EVENTS_PER_CYCLE))) begin
        value.present = 1'b0;
        value.sent = value.cnt;
      end else if (member && (start < SUM_W'(EVENTS_PER_CYCLE))) begin
        value.sent = value.sent + FANOUT_CNT_W'(SUM_W'(EVENTS_PER_CYCLE) - start);
      end
      updated[index] = value;
    end

    rec_index = '0;
    recs = '0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      track_event = '0;
      track_event.tag = first.tag;
      track_event.end_pos = first.pos;
      for (int index = 0; index < WINDOW_LITERALS; index++) begin
        value = window[index];
        start = earlier[index];
        reach_end = reach[index];
        if (same[index] && (SUM_W'(slot) >= start) && (SUM_W'(slot) < reach_end)) begin
          rec_index = REC_INDEX_W'(value.sent + FANOUT_CNT_W'(SUM_W'(slot) - start));
          recs = value.recs;
          track_event.lit_len = value.head.lit_len;
          track_event.len_mask = value.head.len_mask;
          track_event.rec = ppk_comp_rec_t'(recs[rec_index]);
        end
      end
      beat_event[slot] = track_event;
      beat_event_valid[slot] = (SUM_W'(slot) < total);
    end
  end

  // Hold a beat until the tracker takes it; a beat of retires alone needs no handshake
  assign beat_taken = beat_valid_q && ((beat_event_valid_q == '0) || track_fanout_event_ready);
  assign beat_load = !beat_valid_q || beat_taken;
  assign advance = beat_load && beat_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_event_valid_q <= '0;
      beat_retire_q <= '0;
    end else if (beat_load) begin
      beat_valid_q <= beat_any;
      beat_event_valid_q <= beat_any ? beat_event_valid : '0;
      beat_retire_q <= beat_any ? beat_retire : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      beat_event_q <= beat_event;
    end
  end

  // Move the pairs on: drop finished pairs, then fill from the read step's head
  // The head's records are taken only once both registers are finished, so a head
  // that finds no free register was never touched and can stay in the read step.
  always_comb begin
    literal_t [PAIR-1:0] pair;
    literal_t            first_slot;
    literal_t            second_slot;
    logic                done;
    logic     [     1:0] count;
    next_pair = '0;
    next_pair_valid = '0;
    count = '0;
    for (int index = 0; index < 2; index++) begin
      first_slot = advance ? updated[index*PAIR] : window[index*PAIR];
      second_slot = advance ? updated[index*PAIR+1] : window[index*PAIR+1];
      pair = {second_slot, first_slot};
      done = !first_slot.present && !second_slot.present;
      if (pair_valid_q[index] && !(advance && done)) begin
        next_pair[count[0]] = pair;
        next_pair_valid[count[0]] = 1'b1;
        count = count + 1'b1;
      end
    end
    first_slot = (use_head && advance) ? updated[2*PAIR] : head_literal[0];
    second_slot = (use_head && advance) ? updated[2*PAIR+1] : head_literal[1];
    pair = {second_slot, first_slot};
    done = use_head && advance && !first_slot.present && !second_slot.present;
    read_out_ready = read_out_valid && (done || (count < 2'd2));
    if (read_out_valid && !done && (count < 2'd2)) begin
      next_pair[count[0]] = pair;
      next_pair_valid[count[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= '0;
    end else begin
      pair_valid_q <= next_pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    pair_q <= next_pair;
  end

  // Send the beat
  always_comb begin
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      fanout_track_event[slot] = beat_event_q[slot];
      fanout_track_event_valid[slot] = beat_valid_q && beat_event_valid_q[slot];
    end
  end

  // Count events and finished items
  always_comb begin
    fanout_csr_events = '0;
    if (beat_valid_q && track_fanout_event_ready) begin
      for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
        fanout_csr_events = fanout_csr_events + 3'(beat_event_valid_q[slot]);
      end
    end
  end

  assign fanout_lane_retire = beat_taken ? beat_retire_q : '0;
  assign fanout_idle = !place_valid_q && read_idle && (pair_valid_q == '0) && !beat_valid_q;

endmodule
