// Component record fanout of one lane

module ppk_fanout
  import ppk_pkg::*;
#(
    parameter int unsigned FANOUT_PORTS = 3,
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
    input  logic [PAIR-1:0][     STORE_BLOCK_W-1:0] in_rule_blocks,
    input  logic [PAIR-1:0][                  31:0] in_key,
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
  localparam int unsigned REQS = PAIR * WORDS;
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
  logic       [WINDOW_LITERALS-1:0]                  finished;
  literal_t   [WINDOW_LITERALS-1:0]                  updated;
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
  always_comb begin
    logic [FANOUT_CNT_W-1:0] cnt_used;
    logic [RULE_ADDR_W-1:0] first_word;
    logic [FANOUT_CNT_W:0] span;
    for (int slot = 0; slot < PAIR; slot++) begin
      cnt_used = '0;
      if (in_present[slot] && in_has_records[slot]) begin
        cnt_used = (in_cnt[slot] > FANOUT_CNT_W'(FANOUT_MAX)) ? FANOUT_CNT_W'(FANOUT_MAX) : in_cnt[slot];
      end
      first_word = RULE_ADDR_W'(in_rec[slot] >> 1);
      span = (FANOUT_CNT_W + 1)'(in_rec[slot][0]) + (FANOUT_CNT_W + 1)'(cnt_used);
      for (int word = 0; word < WORDS; word++) begin
        place_req_valid[slot*WORDS+word] = (cnt_used != '0) &&
                                           ((FANOUT_CNT_W + 1)'(RECS_PER_WORD * word) < span);
        place_req_addr[slot*WORDS+word] = in_rule_base[slot] + store_place(
            first_word + RULE_ADDR_W'(word), in_rule_blocks[slot], in_key[slot]);
        place_req_bank[slot*WORDS+word] = STORE_BANKS'(1) << store_bank(
            place_req_addr[slot*WORDS+word]);
      end
      place_meta[slot].present = in_present[slot];
      place_meta[slot].head.tag = in_tag[slot];
      place_meta[slot].head.pos = in_pos[slot];
      place_meta[slot].head.lit_len = in_lit_len[slot];
      place_meta[slot].head.len_mask = in_len_mask[slot];
      place_meta[slot].head.last = in_last[slot];
      place_meta[slot].odd = in_rec[slot][0];
      place_meta[slot].cnt = cnt_used;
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
      .ENTRIES(6)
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
    logic [2*WORDS-1:0][REC_BITS-1:0] words;
    for (int slot = 0; slot < PAIR; slot++) begin
      words = read_out_data[slot*WORDS+:WORDS];
      head_literal[slot].present = read_out_valid && read_out_meta[slot].present;
      head_literal[slot].head = read_out_meta[slot].head;
      head_literal[slot].cnt = read_out_meta[slot].cnt;
      head_literal[slot].sent = '0;
      for (int rec = 0; rec < FANOUT_MAX; rec++) begin
        head_literal[slot].recs[rec] = read_out_meta[slot].odd ? words[rec+1] : words[rec];
      end
    end
  end

  // Look at the head only behind two full pairs, so it never skips a register
  assign use_head = (pair_valid_q == 2'b11) && read_out_valid;

  always_comb begin
    for (int slot = 0; slot < PAIR; slot++) begin
      window[slot] = pair_q[0][slot];
      window[slot].present = pair_valid_q[0] && pair_q[0][slot].present;
      window[PAIR+slot] = pair_q[1][slot];
      window[PAIR+slot].present = pair_valid_q[1] && pair_q[1][slot].present;
      window[2*PAIR+slot] = head_literal[slot];
      window[2*PAIR+slot].present = use_head && head_literal[slot].present;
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
    logic [SUM_W-1:0]       left;
    logic [SUM_W-1:0]       total;
    logic [REC_INDEX_W-1:0] rec_index;
    ppk_event_t             track_event;
    first = '0;
    found = 1'b0;
    for (int index = 0; index < WINDOW_LITERALS; index++) begin
      if (window[index].present && !found) begin
        first = window[index].head;
        found = 1'b1;
      end
    end
    beat_any = found;
    total = '0;
    for (int index = 0; index < WINDOW_LITERALS; index++) begin
      same[index] = window[index].present && (window[index].head.tag == first.tag) &&
                    (window[index].head.pos == first.pos);
      left = same[index] ? SUM_W'(window[index].cnt - window[index].sent) : '0;
      earlier[index] = total;
      total = total + left;
      reach[index] = total;
      finished[index] = same[index] && (reach[index] <= SUM_W'(EVENTS_PER_CYCLE));
      updated[index] = window[index];
      if (finished[index]) begin
        updated[index].present = 1'b0;
        updated[index].sent = window[index].cnt;
      end else if (same[index] && (earlier[index] < SUM_W'(EVENTS_PER_CYCLE))) begin
        updated[index].sent = window[index].sent +
                              FANOUT_CNT_W'(SUM_W'(EVENTS_PER_CYCLE) - earlier[index]);
      end
    end

    beat_retire = '0;
    for (int index = 0; index < WINDOW_LITERALS; index++) begin
      beat_retire = beat_retire + RETIRE_W'(finished[index] && window[index].head.last);
    end

    rec_index = '0;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      track_event = '0;
      track_event.tag = first.tag;
      track_event.end_pos = first.pos;
      for (int index = 0; index < WINDOW_LITERALS; index++) begin
        if (same[index] && (SUM_W'(slot) >= earlier[index]) && (SUM_W'(slot) < reach[index])) begin
          rec_index = REC_INDEX_W'(window[index].sent + FANOUT_CNT_W'(SUM_W'(slot) - earlier[index]));
          track_event.lit_len = window[index].head.lit_len;
          track_event.len_mask = window[index].head.len_mask;
          track_event.rec = ppk_comp_rec_t'(window[index].recs[rec_index]);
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
    logic                done;
    logic     [     1:0] count;
    next_pair = '0;
    next_pair_valid = '0;
    count = '0;
    for (int index = 0; index < 2; index++) begin
      for (int slot = 0; slot < PAIR; slot++) begin
        pair[slot] = advance ? updated[index*PAIR+slot] : window[index*PAIR+slot];
      end
      done = (pair[0].present == 1'b0) && (pair[1].present == 1'b0);
      if (pair_valid_q[index] && !(advance && done)) begin
        next_pair[count[0]] = pair;
        next_pair_valid[count[0]] = 1'b1;
        count = count + 1'b1;
      end
    end
    for (int slot = 0; slot < PAIR; slot++) begin
      pair[slot] = (use_head && advance) ? updated[2*PAIR+slot] : head_literal[slot];
    end
    done = use_head && advance && (pair[0].present == 1'b0) && (pair[1].present == 1'b0);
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
