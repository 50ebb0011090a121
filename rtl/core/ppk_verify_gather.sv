// Verifier literal word gather

module ppk_verify_gather
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Items with their hit lists
    input  logic             in_valid,
    output logic             in_ready,
    input  ppk_verify_hits_t in_item,

    // Items with their distinct word reads, registered for the read step
    output logic                                               out_valid,
    input  logic                                               out_ready,
    output ppk_verify_item_t                                   out_item,
    output logic             [ITEM_WORDS-1:0]                  out_req_valid,
    output logic             [ITEM_WORDS-1:0][ LIT_ADDR_W-1:0] out_req_addr,
    output logic             [ITEM_WORDS-1:0][STORE_BANKS-1:0] out_req_bank
);

  localparam int unsigned COUNT_W = $clog2(ITEM_LITERALS * LITERAL_WORDS + 1);
  localparam int unsigned ITEM_READS = ITEM_LITERALS * LITERAL_WORDS;

  // Items from the walk, behind a skid buffer so that no ready runs back through the walk
  logic skid_valid;
  logic skid_ready;
  ppk_verify_hits_t skid_item;
  ppk_verify_hit_t [ITEM_LITERALS-1:0] skid_hits;
  logic [ITEM_READS*ITEM_READS-1:0] skid_same;

  // Item being gathered, with the words its literals share
  logic valid_q;
  ppk_verify_hits_t item_q;
  logic [ITEM_READS*ITEM_READS-1:0] same_q;
  ppk_verify_hit_t [ITEM_LITERALS-1:0] hits;
  logic [ITEM_LITERALS-1:0] present;

  // Words of each literal, first reads and their places
  logic need[ITEM_LITERALS][LITERAL_WORDS];
  logic [LIT_ADDR_W-1:0] word[ITEM_LITERALS][LITERAL_WORDS];
  logic fresh[ITEM_LITERALS][LITERAL_WORDS];
  logic [COUNT_W-1:0] place[ITEM_LITERALS][LITERAL_WORDS];
  logic [ITEM_LITERALS-1:0] take;
  logic [ITEM_LITERALS-1:0] left;
  logic done;
  logic fire;
  ppk_verify_item_t item;
  logic [ITEM_WORDS-1:0] req_valid;
  logic [ITEM_WORDS-1:0][LIT_ADDR_W-1:0] req_word;

  // Reads placed in the region, before their base is added
  logic placed_valid_q;
  ppk_verify_item_t placed_item_q;
  logic [ITEM_WORDS-1:0] placed_req_valid_q;
  logic [ITEM_WORDS-1:0][LIT_ADDR_W-1:0] placed_req_word_q;
  logic placed_move;

  // Bit of the shared-word matrix for word index of a literal and word other_index of other
  function automatic int share_index(input int literal, input int index, input int other,
                                     input int other_index);
    return (literal * LITERAL_WORDS + index) * ITEM_READS + other * LITERAL_WORDS + other_index;
  endfunction

  ppk_skid #(
      .WIDTH($bits(ppk_verify_hits_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_item),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_item)
  );

  // Find the words that each literal shares with an earlier one, a cycle ahead of their use
  assign skid_hits = skid_item.hit;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the word fields are read here
    ppk_verify_hit_t hit;
    ppk_verify_hit_t other_hit;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      hit = skid_hits[literal];
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        for (int other = 0; other < ITEM_LITERALS; other++) begin
          other_hit = skid_hits[other];
          for (int other_index = 0; other_index < LITERAL_WORDS; other_index++) begin
            skid_same[share_index(literal, index, other, other_index)] = (other < literal) &&
                other_hit.long_literal && (2'(other_index) <= other_hit.span) &&
                ((other_hit.word + LIT_ADDR_W'(other_index)) == (hit.word + LIT_ADDR_W'(index)));
          end
        end
      end
    end
  end

  // Find each literal's words and those that an earlier literal of the item already reads
  assign hits = item_q.hit;
  assign present = item_q.present;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the word fields are read here
    ppk_verify_hit_t hit;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            seen;
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      hit = hits[literal];
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        need[literal][index] = present[literal] && hit.long_literal && (2'(index) <= hit.span);
        word[literal][index] = hit.word + LIT_ADDR_W'(index);
      end
    end
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        seen = 1'b0;
        for (int other = 0; other < ITEM_LITERALS; other++) begin
          for (int other_index = 0; other_index < LITERAL_WORDS; other_index++) begin
            seen = seen ||
                (present[other] && same_q[share_index(literal, index, other, other_index)]);
          end
        end
        fresh[literal][index] = need[literal][index] && !seen;
      end
    end
  end

  // Number the first reads in order and take the literals whose reads fit in four
  // A literal past the fourth distinct word, which only an image outside the limits has,
  // waits for the next cycle, so the item leaves in parts.
  always_comb begin
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        place[literal][index] = count;
        count = count + COUNT_W'(fresh[literal][index]);
      end
      take[literal] = present[literal] && (count <= COUNT_W'(ITEM_WORDS));
    end
  end

  // Point every word of a taken literal at its read, its own or an earlier literal's
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // The region word and span became word places
    ppk_verify_hit_t                                      hit;
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_verify_lit_t                                      value;
    logic            [  ITEM_WORD_W-1:0]                  slot;
    logic            [LITERAL_WORDS-1:0][ITEM_WORD_W-1:0] word_place;
    ppk_verify_lit_t [ITEM_LITERALS-1:0]                  list;
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      hit = hits[literal];
      value.direct = hit.direct;
      value.lookup = hit.lookup;
      value.last = hit.last;
      value.nocase = hit.nocase;
      value.long_literal = hit.long_literal;
      value.offset = hit.offset;
      value.lit_len = hit.lit_len;
      value.len_mask = hit.len_mask;
      value.rec = hit.rec;
      value.cnt = hit.cnt;
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        slot = ITEM_WORD_W'(place[literal][index]);
        if (!fresh[literal][index]) begin
          slot = '0;
          for (int other = 0; other < ITEM_LITERALS; other++) begin
            for (int other_index = 0; other_index < LITERAL_WORDS; other_index++) begin
              if (fresh[other][other_index] && same_q[share_index(
                      literal, index, other, other_index
                  )]) begin
                slot = slot | ITEM_WORD_W'(place[other][other_index]);
              end
            end
          end
        end
        word_place[index] = slot;
      end
      value.word_place = word_place;
      list[literal] = value;
    end
    item.head = item_q.head;
    item.present = take;
    item.literal = list;
  end

  // Place the first reads on the four requests
  always_comb begin
    for (int req = 0; req < ITEM_WORDS; req++) begin
      req_word[req]  = '0;
      req_valid[req] = 1'b0;
      for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
        for (int index = 0; index < LITERAL_WORDS; index++) begin
          if (fresh[literal][index] && take[literal] &&
              (place[literal][index] == COUNT_W'(req))) begin
            req_word[req]  = req_word[req] | word[literal][index];
            req_valid[req] = 1'b1;
          end
        end
      end
    end
  end

  // Step through the item, then take the next
  assign left = present & ~take;
  assign done = (left == '0);
  assign placed_move = placed_valid_q && (!out_valid || out_ready);
  assign fire = valid_q && (!placed_valid_q || placed_move);
  assign skid_ready = !valid_q || (fire && done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (skid_ready) begin
      valid_q <= skid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_ready && skid_valid) begin
      item_q <= skid_item;
      same_q <= skid_same;
    end else if (fire) begin
      item_q.present <= left;
    end
  end

  // Register the placed reads, then add the base and decode the banks
  // The base is added a cycle after the placement, because the two together miss the clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed_valid_q <= 1'b0;
    end else if (!placed_valid_q || placed_move) begin
      placed_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      placed_item_q      <= item;
      placed_req_valid_q <= req_valid;
      placed_req_word_q  <= req_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!out_valid || out_ready) begin
      out_valid <= placed_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (placed_move) begin
      out_item      <= placed_item_q;
      out_req_valid <= placed_req_valid_q;
      for (int req = 0; req < ITEM_WORDS; req++) begin
        out_req_addr[req] <= placed_item_q.head.lit_base + placed_req_word_q[req];
        out_req_bank[req] <= STORE_BANKS'(1) << STORE_BANK_W'(
            placed_item_q.head.lit_base + placed_req_word_q[req]);
      end
    end
  end

endmodule
