// Verifier literal pairs across items

module ppk_verify_pair
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Items with their words, in order
    input  logic                                          in_valid,
    output logic                                          in_ready,
    input  ppk_verify_item_t                              in_item,
    input  logic             [ITEM_WORDS-1:0][WORD_W-1:0] in_data,

    // Two literals a cycle, bytes lined up
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic             [1:0] out_present,
    output ppk_verify_pick_t [1:0] out_pick
);

  localparam int unsigned RULE_WORD_W = $clog2(FANOUT_WORDS + 1);

  // Item held after its first literals left, its words with it
  logic                                                    hold_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The held item's literals left are kept apart in hold_left_q
  ppk_verify_item_t                                        hold_item_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   ITEM_WORDS-1:0][       WORD_W-1:0] hold_data_q;
  logic             [ITEM_LITERALS-1:0]                    hold_left_q;

  logic             [ITEM_LITERALS-1:0]                    held;
  logic             [ITEM_LITERALS-1:0]                    head;
  logic             [ITEM_LITERALS-1:0]                    held_rest;
  logic             [ITEM_LITERALS-1:0]                    head_rest;
  logic             [ITEM_LITERALS-1:0]                    held_first;
  logic             [ITEM_LITERALS-1:0]                    held_second;
  logic             [ITEM_LITERALS-1:0]                    head_first;
  logic             [ITEM_LITERALS-1:0]                    head_second;
  logic             [ITEM_LITERALS-1:0]                    held_take;
  logic             [ITEM_LITERALS-1:0]                    head_take;
  logic             [              1:0]                    from_head;
  logic             [              1:0][ITEM_LITERALS-1:0] pick;
  logic             [              1:0]                    found;
  ppk_verify_lit_t  [              1:0]                    literal;
  logic             [              1:0][  RULE_WORD_W-1:0] rule_words;
  logic             [              1:0][ STORE_BANK_W-1:0] rule_bank;
  logic                                                    rule_overlap;
  logic                                                    both;
  logic                                                    fire;
  logic                                                    held_empty;

  // Literal lists, copied out of the items for the loops below
  ppk_verify_lit_t  [ITEM_LITERALS-1:0]                    held_list;
  ppk_verify_lit_t  [ITEM_LITERALS-1:0]                    head_list;

  assign held_list = hold_item_q.literal;
  assign head_list = in_item.literal;

  function automatic logic [ITEM_LITERALS-1:0] lowest(input logic [ITEM_LITERALS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Rule store words of a literal, counted as if it were confirmed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RULE_WORD_W-1:0] words_of(input ppk_verify_lit_t value);
    logic [  FANOUT_CNT_W:0] records;
    logic [FANOUT_CNT_W-1:0] count;
    count   = (value.cnt > FANOUT_CNT_W'(FANOUT_MAX)) ? FANOUT_CNT_W'(FANOUT_MAX) : value.cnt;
    records = (FANOUT_CNT_W + 1)'(value.rec[0]) + (FANOUT_CNT_W + 1)'(count) + 1'b1;
    return (value.direct || value.lookup) ? RULE_WORD_W'(records >> 1) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the first literal from the held item, else from the head, and the second after it
  assign held = hold_valid_q ? hold_left_q : '0;
  assign head = in_valid ? in_item.present : '0;
  assign held_first = lowest(held);
  assign held_rest = held & ~held_first;
  assign held_second = lowest(held_rest);
  assign head_first = lowest(head);
  assign head_rest = head & ~head_first;
  assign head_second = lowest(head_rest);

  always_comb begin
    ppk_verify_lit_t value;
    logic [ITEM_LITERALS-1:0] mask;
    if (held != '0) begin
      from_head[0] = 1'b0;
      pick[0] = held_first;
      if (held_rest != '0) begin
        from_head[1] = 1'b0;
        pick[1] = held_second;
      end else begin
        from_head[1] = 1'b1;
        pick[1] = head_first;
      end
    end else begin
      from_head = 2'b11;
      pick[0]   = head_first;
      pick[1]   = head_second;
    end
    for (int slot = 0; slot < 2; slot++) begin
      literal[slot] = '0;
      mask = pick[slot];
      for (int index = 0; index < ITEM_LITERALS; index++) begin
        value = from_head[slot] ? head_list[index] : held_list[index];
        if (mask[index]) begin
          literal[slot] = literal[slot] | value;
        end
      end
      found[slot] = (pick[slot] != '0);
      rule_words[slot] = words_of(literal[slot]);
      rule_bank[slot] = STORE_BANK_W'(from_head[slot] ? in_item.head.rule_base :
                                                        hold_item_q.head.rule_base) +
                        STORE_BANK_W'(literal[slot].rec >> 1);
    end
  end

  // Keep the two literals' record words in distinct banks
  // Two literals of one position never meet in a bank, but a pair that straddles two
  // positions can, and then the second literal goes in the next cycle.
  always_comb begin
    logic [STORE_BANK_W-1:0] ahead;
    logic [STORE_BANK_W-1:0] behind;
    ahead = rule_bank[1] - rule_bank[0];
    behind = rule_bank[0] - rule_bank[1];
    rule_overlap = (rule_words[0] != '0) && (rule_words[1] != '0) &&
                   ((ahead < STORE_BANK_W'(rule_words[0])) ||
                    (behind < STORE_BANK_W'(rule_words[1])));
  end

  // Keep a pair within the fanout's six rule store reads
  assign both = found[1] && !rule_overlap &&
                (((RULE_WORD_W + 1)'(rule_words[0]) + (RULE_WORD_W + 1)'(rule_words[1])) <=
                 (RULE_WORD_W + 1)'(FANOUT_WORDS));
  assign out_valid = found[0];
  assign out_present = {both, found[0]};
  assign fire = out_valid && out_ready;

  assign held_take = (from_head[0] ? '0 : pick[0]) | ((!from_head[1] && both) ? pick[1] : '0);
  assign head_take = (from_head[0] ? pick[0] : '0) | ((from_head[1] && both) ? pick[1] : '0);
  assign held_empty = ((held & ~held_take) == '0);

  // Move the head into the hold once the held item is done, with what it has left
  assign in_ready = fire && held_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_left_q  <= '0;
    end else if (fire) begin
      if (!held_empty) begin
        hold_left_q <= held & ~held_take;
      end else begin
        hold_valid_q <= in_valid && ((head & ~head_take) != '0);
        hold_left_q  <= head & ~head_take;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire && held_empty && in_valid) begin
      hold_item_q <= in_item;
      hold_data_q <= in_data;
    end
  end

  // Line each literal's bytes up with the window, last byte at byte 63
  always_comb begin
    logic             [(LITERAL_WORDS*WORD_BYTES+TAIL_BYTES)*8-1:0]                  extended;
    logic             [                             ITEM_WORDS-1:0][     WORD_W-1:0] words;
    logic             [                                        6:0]                  shift_bytes;
    ppk_verify_lit_t                                                                 value;
    logic             [                          LITERAL_WORDS-1:0][ITEM_WORD_W-1:0] places;
    ppk_verify_pick_t                                                                result;
    for (int slot = 0; slot < 2; slot++) begin
      words = from_head[slot] ? in_data : hold_data_q;
      value = literal[slot];
      places = value.word_place;
      result.head = from_head[slot] ? in_item.head : hold_item_q.head;
      result.literal = value;
      shift_bytes = 7'({value.offset, 3'b000}) + 7'(value.lit_len);
      extended = {words[places[2]], words[places[1]], words[places[0]], {(TAIL_BYTES * 8) {1'b0}}};
      result.bytes = (TAIL_BYTES * 8)'(extended >> {shift_bytes, 3'b000});
      out_pick[slot] = result;
    end
  end

endmodule
