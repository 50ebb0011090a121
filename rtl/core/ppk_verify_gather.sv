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
    output logic                                          out_valid,
    input  logic                                          out_ready,
    output ppk_verify_item_t                              out_item,
    output logic             [ITEM_WORDS-1:0]             out_req_valid,
    output logic             [ITEM_WORDS-1:0][ LIT_ADDR_W-1:0] out_req_addr,
    output logic             [ITEM_WORDS-1:0][STORE_BANKS-1:0] out_req_bank
);

  localparam int unsigned COUNT_W = $clog2(ITEM_LITERALS * LITERAL_WORDS + 1);

  // Item being gathered
  logic                                                        valid_q;
  ppk_verify_hits_t                                            item_q;

  // Words of each literal, first reads and their places
  logic             [ITEM_LITERALS-1:0][LITERAL_WORDS-1:0]                  need;
  logic             [ITEM_LITERALS-1:0][LITERAL_WORDS-1:0][LIT_ADDR_W-1:0] word;
  logic             [ITEM_LITERALS-1:0][LITERAL_WORDS-1:0]                  fresh;
  logic             [ITEM_LITERALS-1:0][LITERAL_WORDS-1:0][   COUNT_W-1:0] place;
  logic             [ITEM_LITERALS-1:0]                                     take;
  logic             [ITEM_LITERALS-1:0]                                     left;
  logic                                                                     done;
  logic                                                                     fire;
  ppk_verify_item_t                                                         item;
  logic             [ITEM_WORDS-1:0]                                        req_valid;
  logic             [ITEM_WORDS-1:0][ LIT_ADDR_W-1:0]                       req_addr;
  logic             [ITEM_WORDS-1:0][STORE_BANKS-1:0]                       req_bank;

  // Find each literal's words and those that an earlier literal of the item already reads
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the word fields are read here
    ppk_verify_hit_t hit;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            seen;
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      hit = item_q.hit[literal];
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        need[literal][index] = item_q.present[literal] && hit.long_literal &&
                               (2'(index) <= hit.span);
        word[literal][index] = hit.word + LIT_ADDR_W'(index);
      end
    end
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      for (int index = 0; index < LITERAL_WORDS; index++) begin
        seen = 1'b0;
        for (int other = 0; other < literal; other++) begin
          for (int other_index = 0; other_index < LITERAL_WORDS; other_index++) begin
            seen = seen || (need[other][other_index] &&
                            (word[other][other_index] == word[literal][index]));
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
      take[literal] = item_q.present[literal] && (count <= COUNT_W'(ITEM_WORDS));
    end
  end

  // Point every word of a taken literal at its read, its own or an earlier literal's
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // The region word and span became word places
    ppk_verify_hit_t                     hit;
    /* verilator lint_on UNUSEDSIGNAL */
    ppk_verify_lit_t                     value;
    logic            [ITEM_WORD_W-1:0]   slot;
    item.head = item_q.head;
    item.present = take;
    for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
      hit = item_q.hit[literal];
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
          for (int other = 0; other < literal; other++) begin
            for (int other_index = 0; other_index < LITERAL_WORDS; other_index++) begin
              if (fresh[other][other_index] &&
                  (word[other][other_index] == word[literal][index])) begin
                slot = slot | ITEM_WORD_W'(place[other][other_index]);
              end
            end
          end
        end
        value.word_place[index] = slot;
      end
      item.literal[literal] = value;
    end
  end

  // Place the first reads on the four requests, in the region and in their banks
  always_comb begin
    logic [LIT_ADDR_W-1:0] region_word;
    for (int req = 0; req < ITEM_WORDS; req++) begin
      region_word = '0;
      req_valid[req] = 1'b0;
      for (int literal = 0; literal < ITEM_LITERALS; literal++) begin
        for (int index = 0; index < LITERAL_WORDS; index++) begin
          if (fresh[literal][index] && take[literal] &&
              (place[literal][index] == COUNT_W'(req))) begin
            region_word = region_word | word[literal][index];
            req_valid[req] = 1'b1;
          end
        end
      end
      req_addr[req] = item_q.head.lit_base + region_word;
      req_bank[req] = STORE_BANKS'(1) << STORE_BANK_W'(item_q.head.lit_base[STORE_BANK_W-1:0] +
                                                         region_word[STORE_BANK_W-1:0]);
    end
  end

  // Step through the item, then take the next
  assign left = item_q.present & ~take;
  assign done = (left == '0);
  assign fire = valid_q && (!out_valid || out_ready);
  assign in_ready = !valid_q || (fire && done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (in_ready) begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      item_q <= in_item;
    end else if (fire) begin
      item_q.present <= left;
    end
  end

  // Register the reads ahead of the read step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!out_valid || out_ready) begin
      out_valid <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      out_item      <= item;
      out_req_valid <= req_valid;
      out_req_addr  <= req_addr;
      out_req_bank  <= req_bank;
    end
  end

endmodule
