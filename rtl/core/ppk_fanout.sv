// Component record fanout of one lane

module ppk_fanout
  import ppk_pkg::*;
#(
    parameter int unsigned FANOUT_PORTS = 2
) (
    input logic clk,
    input logic rst_n,

    // Detected literals in position order
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic [       TAG_W-1:0] in_tag,
    input  logic [       POS_W-1:0] in_pos,
    input  logic [ RULE_ADDR_W-1:0] in_rule_base,
    input  logic [STORE_BLOCK_W-1:0] in_rule_blocks,
    input  logic [            31:0] in_key,
    input  logic [       REC_W-1:0] in_rec,
    input  logic [FANOUT_CNT_W-1:0] in_cnt,
    input  logic [   LIT_LEN_W-1:0] in_lit_len,
    input  logic [             2:0] in_len_mask,
    input  logic                    in_has_records,
    input  logic                    in_last,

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

    // Item done, with its last event taken
    output logic       fanout_lane_retire,
    output logic [2:0] fanout_csr_events,
    output logic       fanout_idle
);

  localparam int unsigned RECS_PER_WORD = 2;
  localparam int unsigned REC_BITS = WORD_W / RECS_PER_WORD;
  localparam int unsigned WORDS = FANOUT_MAX / RECS_PER_WORD + 1;
  localparam int unsigned RECS = WORDS * RECS_PER_WORD;
  localparam int unsigned INDEX_W = $clog2(RECS);

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [POS_W-1:0]     pos;
    logic [LIT_LEN_W-1:0] lit_len;
    logic [2:0]           len_mask;
    logic                 last;
  } head_t;

  typedef struct packed {
    head_t                   head;
    logic                    odd;
    logic [FANOUT_CNT_W-1:0] cnt;
  } item_t;

  item_t                                     read_in_meta;
  logic  [       WORDS-1:0]                  read_in_req_valid;
  logic  [       WORDS-1:0][RULE_ADDR_W-1:0] read_in_req_addr;
  logic                                      read_out_valid;
  logic                                      read_out_ready;
  item_t                                     read_out_meta;
  logic  [       WORDS-1:0][     WORD_W-1:0] read_out_data;
  logic                                      read_idle;

  logic  [ RULE_ADDR_W-1:0]                  first_word;
  logic  [  FANOUT_CNT_W:0]                  span;
  logic  [FANOUT_CNT_W-1:0]                  cnt_used;

  logic                                      emit_valid_q;
  head_t                                     emit_item_q;
  logic  [        RECS-1:0][   REC_BITS-1:0] emit_recs_q;
  logic  [     INDEX_W-1:0]                  emit_index_q;
  logic  [FANOUT_CNT_W-1:0]                  emit_left_q;
  logic  [FANOUT_CNT_W-1:0]                  emit_count;
  logic                                      emit_final;
  logic                                      emit_done;
  logic                                      emit_load;

  // Words holding records rec to rec + cnt - 1
  assign cnt_used = in_has_records ? in_cnt : '0;
  assign first_word = RULE_ADDR_W'(in_rec >> 1);
  assign span = (FANOUT_CNT_W + 1)'(in_rec[0]) + (FANOUT_CNT_W + 1)'(cnt_used);

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      read_in_req_valid[word] = (cnt_used != '0) &&
                                ((FANOUT_CNT_W + 1)'(RECS_PER_WORD * word) < span);
      read_in_req_addr[word] = in_rule_base +
                               store_place(first_word + RULE_ADDR_W'(word), in_rule_blocks, in_key);
    end
    read_in_meta.head.tag = in_tag;
    read_in_meta.head.pos = in_pos;
    read_in_meta.head.lit_len = in_lit_len;
    read_in_meta.head.len_mask = in_len_mask;
    read_in_meta.head.last = in_last;
    read_in_meta.odd = in_rec[0];
    read_in_meta.cnt = cnt_used;
  end

  ppk_verify_read #(
      .PORTS  (FANOUT_PORTS),
      .REQS   (WORDS),
      .META_W ($bits(item_t)),
      .ADDR_W (RULE_ADDR_W),
      .ENTRIES(4)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_meta       (read_in_meta),
      .in_req_valid  (read_in_req_valid),
      .in_req_addr   (read_in_req_addr),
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

  // Send up to four events a cycle
  assign emit_count = (emit_left_q > FANOUT_CNT_W'(EVENTS_PER_CYCLE)) ?
                      FANOUT_CNT_W'(EVENTS_PER_CYCLE) : emit_left_q;
  assign emit_final = (emit_left_q <= FANOUT_CNT_W'(EVENTS_PER_CYCLE));
  assign emit_done = emit_valid_q && ((emit_left_q == '0) ||
                                      (emit_final && track_fanout_event_ready));
  assign emit_load = !emit_valid_q || emit_done;
  assign read_out_ready = emit_load;

  always_comb begin
    ppk_event_t         track_event;
    logic [INDEX_W-1:0] rec_index;
    for (int slot = 0; slot < EVENTS_PER_CYCLE; slot++) begin
      track_event.tag = emit_item_q.tag;
      track_event.end_pos = emit_item_q.pos;
      track_event.lit_len = emit_item_q.lit_len;
      track_event.len_mask = emit_item_q.len_mask;

      // Give zeros past the last record, which only slots without a valid reach
      rec_index = emit_index_q + INDEX_W'(slot);
      if ((RECS == 2 ** INDEX_W) || (rec_index < INDEX_W'(RECS))) begin
        track_event.rec = ppk_comp_rec_t'(emit_recs_q[rec_index]);
      end else begin
        track_event.rec = '0;
      end
      fanout_track_event[slot] = track_event;
      fanout_track_event_valid[slot] = emit_valid_q && (FANOUT_CNT_W'(slot) < emit_left_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 1'b0;
      emit_left_q  <= '0;
      emit_index_q <= '0;
    end else if (emit_load) begin
      emit_valid_q <= read_out_valid;
      emit_left_q  <= read_out_meta.cnt;
      emit_index_q <= INDEX_W'(read_out_meta.odd);
    end else if (track_fanout_event_ready && (emit_left_q != '0)) begin
      emit_left_q  <= emit_left_q - emit_count;
      emit_index_q <= emit_index_q + INDEX_W'(EVENTS_PER_CYCLE);
    end
  end

  always_ff @(posedge clk) begin
    if (emit_load && read_out_valid) begin
      emit_item_q <= read_out_meta.head;
      emit_recs_q <= read_out_data;
    end
  end

  // Count events and finished items
  assign fanout_lane_retire = emit_done && emit_item_q.last;
  assign fanout_csr_events = (emit_valid_q && track_fanout_event_ready) ? 3'(emit_count) : '0;
  assign fanout_idle = read_idle && !emit_valid_q;

endmodule
