// Context load stream to one lane

module ppk_ctx_load
  import ppk_pkg::*;
#(
    parameter int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    parameter int unsigned BANKS = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned BANK_ADDR_W = ENTRY_W + CTX_BEAT_W - BANK_W,
    localparam int unsigned COUNT_W = CTX_BEAT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Stream requests
    input  logic               start_valid,
    output logic               start_ready,
    input  logic [ENTRY_W-1:0] start_entry,
    input  logic [  TAG_W-1:0] start_tag,
    input  logic [COUNT_W-1:0] start_beats,
    input  logic               start_clear_valid,
    input  logic               start_error,
    input  logic               start_empty,

    // Fill progress of the entry being streamed
    input logic [ENTRIES-1:0]                                  entry_filling,
    input logic [ENTRIES-1:0]                                  entry_fill_error,
    input logic [ENTRIES-1:0][CTX_BEAT_W-1:0]                  entry_fail_low,
    input logic [CTX_FILL_SLOTS-1:0]                           slot_busy,
    input logic [CTX_FILL_SLOTS-1:0][ENTRY_W-1:0]              slot_entry,
    input logic [CTX_FILL_SLOTS-1:0][CTX_BEATS-1:0]            slot_landed,
    input logic [CTX_FILL_SLOTS-1:0]                           slot_error,
    input logic [CTX_FILL_SLOTS-1:0][CTX_BEAT_W-1:0]           slot_fail_low,
    input logic [CTX_FILL_SLOTS-1:0]                           slot_muted,

    // Bank reads
    output logic                               load_bank_valid,
    output logic [     BANK_W-1:0]             load_bank_index,
    output logic [BANK_ADDR_W-1:0]             load_bank_addr,
    input  logic                               bank_load_grant,
    input  logic [      BANKS-1:0][WORD_W-1:0] bank_read_data,

    // Lane
    output logic          ctx_lane_load_valid,
    input  logic          lane_ctx_load_ready,
    output ppk_ctx_beat_t ctx_lane_load,
    output logic          load_idle
);

  localparam int unsigned OUT_DEPTH = 3;

  logic                                    active_q;
  logic          [            ENTRY_W-1:0] entry_q;
  logic          [              TAG_W-1:0] tag_q;
  logic          [            COUNT_W-1:0] beat_q;
  logic          [            COUNT_W-1:0] beats_q;
  logic                                    clear_valid_q;
  logic                                    error_q;
  logic                                    empty_q;
  logic                                    beat_last;
  logic                                    read_fire;
  logic                                    start_fire;
  logic                                    filling;
  logic                                    landed;
  logic [CTX_FILL_SLOTS-1:0]               slot_landed_beat;
  logic                                    landed_error;
  logic          [         CTX_BEAT_W-1:0] landed_fail_low;
  logic                                    beat_error;

  logic                                    inflight_q;
  logic          [             BANK_W-1:0] inflight_bank_q;
  ppk_ctx_beat_t                           inflight_beat_q;
  ppk_ctx_beat_t                           out_in;
  logic                                    out_in_ready;
  logic          [$clog2(OUT_DEPTH+1)-1:0] out_count;

  assign start_ready = !active_q;
  assign start_fire = start_valid && !active_q;

  // Take each fill slot's landed bit of the current beat, one slot at a time because Icarus
  // cannot select a bit of a variably indexed row
  for (genvar slot = 0; slot < CTX_FILL_SLOTS; slot++) begin : g_landed
    assign slot_landed_beat[slot] = slot_landed[slot][beat_q[CTX_BEAT_W-1:0]];
  end

  // Find the beat in the fill still writing the entry. A slot that a save has muted no longer
  // writes, so its beats count as landed and free of errors.
  always_comb begin
    filling = entry_filling[entry_q];
    landed = 1'b0;
    landed_error = 1'b0;
    landed_fail_low = '0;
    for (int slot = 0; slot < CTX_FILL_SLOTS; slot++) begin
      if (slot_busy[slot] && (slot_entry[slot] == entry_q)) begin
        landed = slot_landed_beat[slot] || slot_muted[slot];
        landed_error = slot_error[slot] && !slot_muted[slot];
        landed_fail_low = slot_fail_low[slot];
      end
    end
  end

  // Mark a beat when it or a beat before it failed. Beats are read in index order, each once
  // landed, so the outcome depends only on the beats the job reads.
  assign beat_error = filling ?
      (landed_error && (landed_fail_low <= beat_q[CTX_BEAT_W-1:0])) :
      (entry_fill_error[entry_q] && (entry_fail_low[entry_q] <= beat_q[CTX_BEAT_W-1:0]));

  // Read beats in index order while the output FIFO has room
  assign beat_last = (beat_q == beats_q - 1'b1);
  assign load_bank_valid = active_q && ((32'(out_count) + 32'(inflight_q)) < OUT_DEPTH) &&
                           (error_q || empty_q || !filling || landed);
  assign load_bank_index = beat_q[BANK_W-1:0];
  assign load_bank_addr = {entry_q, beat_q[CTX_BEAT_W-1:BANK_W]};
  assign read_fire = load_bank_valid && bank_load_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      if (start_fire) begin
        active_q <= 1'b1;
      end else if (read_fire && beat_last) begin
        active_q <= 1'b0;
      end
      inflight_q <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      entry_q <= start_entry;
      tag_q <= start_tag;
      beat_q <= '0;
      beats_q <= start_beats;
      clear_valid_q <= start_clear_valid;
      error_q <= start_error;
      empty_q <= start_empty;
    end else if (read_fire) begin
      beat_q <= beat_q + 1'b1;
    end
    if (read_fire) begin
      inflight_bank_q <= load_bank_index;
      inflight_beat_q.tag <= tag_q;
      inflight_beat_q.index <= beat_q[CTX_BEAT_W-1:0];
      inflight_beat_q.data <= '0;
      inflight_beat_q.last <= beat_last;
      inflight_beat_q.error <= error_q || (beat_error && !empty_q);
    end
  end

  // Shape the header of a context that starts empty. A FLOW_START job uses nothing of the
  // context, so it gets a header of zeros without waiting for the fill.
  always_comb begin
    out_in = inflight_beat_q;
    out_in.data = bank_read_data[inflight_bank_q];
    if (inflight_beat_q.error || empty_q) begin
      out_in.data = '0;
    end else if (clear_valid_q && (inflight_beat_q.index == CTX_BEAT_W'(CTX_HDR_BEAT))) begin
      out_in.data[0] = 1'b0;
    end
  end

  ppk_fifo #(
      .WIDTH($bits(ppk_ctx_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight_q),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(ctx_lane_load_valid),
      .out_ready(lane_ctx_load_ready),
      .out_data (ctx_lane_load),
      .count    (out_count)
  );

  assign load_idle = !active_q && !inflight_q && !ctx_lane_load_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // Credits keep the output FIFO from overflowing
  logic unused_load;
  assign unused_load = out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
