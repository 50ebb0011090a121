// Context save from one lane

module ppk_ctx_save
  import ppk_pkg::*;
#(
    parameter int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    parameter int unsigned BANKS = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned BANK_ADDR_W = ENTRY_W + CTX_BEAT_W - BANK_W
) (
    input logic clk,
    input logic rst_n,

    // Lane
    input  logic          lane_ctx_save_req_valid,
    output logic          ctx_lane_save_req_ready,
    input  ppk_save_req_t lane_ctx_save_req,
    input  logic          lane_ctx_save_valid,
    output logic          ctx_lane_save_ready,
    input  ppk_ctx_beat_t lane_ctx_save,

    // Entry of the job, and whether a write-back is still reading it
    input  logic [ENTRY_W-1:0] req_entry,
    input  logic               req_none,
    output logic               save_accept,
    output logic [ENTRY_W-1:0] save_entry,
    output logic               save_none,
    output logic               save_mute,
    output logic               save_mute_write,
    input  logic               entry_blocked,
    input  logic               entry_filling,

    // Bank writes
    output logic                   save_bank_valid,
    output logic [     BANK_W-1:0] save_bank_index,
    output logic [BANK_ADDR_W-1:0] save_bank_addr,
    output logic [     WORD_W-1:0] save_bank_data,
    input  logic                   bank_save_grant,

    // Commit to the tags
    output logic           commit_valid,
    input  logic           commit_ready,
    output ppk_save_kind_e commit_kind,
    output ppk_ctx_hdr_t   commit_header,
    output logic           save_idle
);

  localparam int unsigned BEAT_DEPTH = 2;

  logic                                      active_q;
  ppk_save_kind_e                            kind_q;
  logic           [             ENTRY_W-1:0] entry_q;
  logic                                      none_q;
  logic                                      header_done_q;
  ppk_ctx_hdr_t                              header_q;
  logic                                      beat_valid;
  logic                                      beat_pop;
  ppk_ctx_beat_t                             beat_head;
  logic           [$clog2(BEAT_DEPTH+1)-1:0] beat_count;

  assign ctx_lane_save_req_ready = !active_q;
  assign save_accept = lane_ctx_save_req_valid && !active_q;
  assign save_entry = entry_q;
  assign save_none = none_q;

  // A write or a drop rewrites every beat in use, so the fill stops writing the entry. A drop
  // writes no header, so the fill's header still lands.
  assign save_mute = save_accept && !req_none && (lane_ctx_save_req.kind != SAVE_DISCARD);
  assign save_mute_write = save_mute && (lane_ctx_save_req.kind == SAVE_WRITE);

  // Hold beats until the request names the entry
  ppk_fifo #(
      .WIDTH($bits(ppk_ctx_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_ctx_save_valid),
      .in_ready (ctx_lane_save_ready),
      .in_data  (lane_ctx_save),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_head),
      .count    (beat_count)
  );

  // Write beats into the pinned entry. A short job can save while its entry still fills, and
  // the fill then drops its beats from the cycle after the accept.
  assign save_bank_valid = active_q && (kind_q == SAVE_WRITE) && !header_done_q && beat_valid &&
                           !entry_blocked;
  assign save_bank_index = beat_head.index[BANK_W-1:0];
  assign save_bank_addr = {entry_q, beat_head.index[CTX_BEAT_W-1:BANK_W]};
  assign save_bank_data = beat_head.data;
  assign beat_pop = save_bank_valid && bank_save_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      header_done_q <= 1'b0;
    end else begin
      if (save_accept) begin
        active_q <= 1'b1;
        header_done_q <= 1'b0;
      end else if (commit_valid && commit_ready) begin
        active_q <= 1'b0;
        header_done_q <= 1'b0;
      end else if (beat_pop && beat_head.last) begin
        header_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (save_accept) begin
      if (req_none) begin
        kind_q <= SAVE_DISCARD;
      end else begin
        kind_q <= lane_ctx_save_req.kind;
      end
      entry_q <= req_entry;
      none_q  <= req_none;
    end
    if (beat_pop && beat_head.last) begin
      header_q <= beat_head.data;
    end
  end

  // Commit once the header is in. A discard also waits for the fill to end, whose error
  // decides whether the entry is dropped.
  assign commit_valid = active_q && ((kind_q != SAVE_WRITE) || header_done_q) &&
                        (none_q || (kind_q != SAVE_DISCARD) || !entry_filling);
  assign commit_kind = kind_q;
  assign commit_header = header_q;
  assign save_idle = !active_q && !beat_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // Tag and flow are checked by the bound checker only
  logic unused_save;
  assign unused_save = ^{beat_count, lane_ctx_save_req.tag, lane_ctx_save_req.flow_id,
                         beat_head.tag, beat_head.error};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
