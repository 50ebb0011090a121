// Context fill engine

module ppk_ctx_fill
  import ppk_pkg::*;
#(
    parameter int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    parameter int unsigned BANKS = 8,
    localparam int unsigned FILL_SLOTS = CTX_FILL_SLOTS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned BANK_ADDR_W = ENTRY_W + CTX_BEAT_W - BANK_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [AXI_ADDR_W-1:0] ctx_base,

    // Fill requests
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [ENTRY_W-1:0] alloc_entry,
    input  logic [ FLOW_W-1:0] alloc_flow,
    input  logic               alloc_head_only,

    // Saves that rewrite an entry while it may still fill
    input logic [LANES-1:0]              save_mute_valid,
    input logic [LANES-1:0][ENTRY_W-1:0] save_mute_entry,
    input logic [LANES-1:0]              save_mute_write,

    // Manager port
    output logic         fill_axi_rd_req_valid,
    input  logic         axi_fill_rd_req_ready,
    output ppk_rd_req_t  fill_axi_rd_req,
    input  logic         axi_fill_rd_resp_valid,
    output logic         fill_axi_rd_resp_ready,
    input  ppk_rd_resp_t axi_fill_rd_resp,

    // Bank writes, never refused
    output logic                   fill_bank_valid,
    output logic [     BANK_W-1:0] fill_bank_index,
    output logic [BANK_ADDR_W-1:0] fill_bank_addr,
    output logic [     WORD_W-1:0] fill_bank_data,

    // Progress per slot, for loads that start before the fill ends
    output logic [FILL_SLOTS-1:0]                slot_busy,
    output logic [FILL_SLOTS-1:0][  ENTRY_W-1:0] slot_entry,
    output logic [FILL_SLOTS-1:0][CTX_BEATS-1:0] slot_landed,
    output logic [FILL_SLOTS-1:0]                slot_error,
    output logic [FILL_SLOTS-1:0][CTX_BEAT_W-1:0] slot_fail_low,
    output logic [FILL_SLOTS-1:0]                slot_muted,

    // Header landed
    output logic                 fill_head_valid,
    output logic [  ENTRY_W-1:0] fill_head_entry,
    output logic                 fill_head_error,
    output ppk_ctx_hdr_t         fill_head_header,

    // Completion
    output logic                          fill_done_valid,
    output logic         [   ENTRY_W-1:0] fill_done_entry,
    output logic                          fill_done_error,
    output logic         [CTX_BEAT_W-1:0] fill_done_fail_low,
    output logic                          fill_read_error,
    output logic         [AXI_ADDR_W-1:0] fill_done_addr,
    output logic                          fill_idle
);

  localparam int unsigned SLOT_INDEX_W = $clog2(FILL_SLOTS);
  localparam int unsigned BURSTS = CTX_BEATS * WORD_BYTES / 256;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned BURST_BEATS = CTX_BURST_BEATS;
  localparam int unsigned REST_BEATS = CTX_BEATS - BURST_BEATS;
  localparam int unsigned FIRST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned REST_W = $clog2(REST_BEATS + 1);
  localparam int unsigned CTX_SHIFT = 10;
  localparam int unsigned BURST_SHIFT = 8;

  typedef logic [SLOT_INDEX_W-1:0] slot_index_t;

  logic         [          FILL_SLOTS-1:0]                 busy_q;
  logic         [          FILL_SLOTS-1:0][   ENTRY_W-1:0] entry_q;
  logic         [          FILL_SLOTS-1:0][   FIRST_W-1:0] first_q;
  logic         [          FILL_SLOTS-1:0][    REST_W-1:0] rest_q;
  logic         [          FILL_SLOTS-1:0][ CTX_BEATS-1:0] landed_q;
  logic         [          FILL_SLOTS-1:0]                 error_q;
  logic         [          FILL_SLOTS-1:0][    FLOW_W-1:0] flow_q;
  logic         [          FILL_SLOTS-1:0][CTX_BEAT_W-1:0] error_beat_q;
  logic         [          FILL_SLOTS-1:0][CTX_BEAT_W-1:0] fail_low_q;
  logic         [          FILL_SLOTS-1:0]                 muted_q;
  logic         [          FILL_SLOTS-1:0]                 mute_set;
  logic         [          FILL_SLOTS-1:0]                 mute_head_q;
  logic         [          FILL_SLOTS-1:0]                 head_only_q;
  logic                                                    issue_last;
  logic         [          FILL_SLOTS-1:0]                 mute_head_set;

  slot_index_t                                             free_slot;
  logic                                                    free_any;
  logic                                                    alloc_fire;
  logic                                                    issue_valid;
  logic                                                    issue_in_ready;
  logic                                                    issue_pop;
  slot_index_t                                             issue_slot;
  logic         [$clog2(FILL_SLOTS+1)-1:0]                 issue_count;
  logic         [             BURST_W-1:0]                 burst_q;
  logic                                                    req_free;
  logic                                                    req_load;
  logic                                                    req_valid_q;
  ppk_rd_req_t                                             req_q;

  logic                                                    resp_fire;
  slot_index_t                                             resp_slot;
  logic         [          CTX_BEAT_W-1:0]                 resp_beat;
  logic                                                    resp_error;
  logic                                                    resp_first;
  logic                                                    resp_final;
  logic                                                    head_valid_q;
  logic         [             ENTRY_W-1:0]                 head_entry_q;
  logic                                                    head_error_q;
  ppk_ctx_hdr_t                                            head_header_q;

  logic                                                    done_valid_q;
  logic         [             ENTRY_W-1:0]                 done_entry_q;
  logic                                                    done_error_q;
  logic         [              FLOW_W-1:0]                 done_flow_q;
  logic         [          CTX_BEAT_W-1:0]                 done_beat_q;
  logic                                                    done_muted_q;
  logic         [          CTX_BEAT_W-1:0]                 done_fail_low_q;

  // Find a free slot
  always_comb begin
    free_slot = '0;
    free_any  = 1'b0;
    for (int slot = FILL_SLOTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = slot_index_t'(slot);
        free_any  = 1'b1;
      end
    end
  end

  assign alloc_ready = free_any;
  assign alloc_fire  = alloc_valid && free_any;

  // Queue slots whose bursts are still to be issued
  ppk_fifo #(
      .WIDTH(SLOT_INDEX_W),
      .DEPTH(FILL_SLOTS)
  ) u_issue_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc_fire),
      .in_ready (issue_in_ready),
      .in_data  (free_slot),
      .out_valid(issue_valid),
      .out_ready(issue_pop),
      .out_data (issue_slot),
      .count    (issue_count)
  );

  // Issue the four bursts of a context back to back. The save of a FLOW_START job rewrites
  // every beat it uses, so its fill reads the header beat alone, for the slot reference.
  assign req_free  = !req_valid_q || axi_fill_rd_req_ready;
  assign req_load  = req_free && issue_valid;
  assign issue_last = head_only_q[issue_slot] || (burst_q == BURST_W'(BURSTS - 1));
  assign issue_pop = req_load && issue_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      burst_q <= '0;
    end else begin
      if (req_free) begin
        req_valid_q <= req_load;
      end
      if (req_load) begin
        burst_q <= issue_last ? '0 : burst_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q.addr <= (ctx_base + (AXI_ADDR_W'(flow_q[issue_slot]) << CTX_SHIFT)) |
                    (AXI_ADDR_W'(burst_q) << BURST_SHIFT);
      req_q.len <= head_only_q[issue_slot] ? 8'd0 : 8'(BURST_BEATS - 1);
      req_q.tag <= CLIENT_TAG_W'(issue_slot) | ((burst_q == '0) ? CTX_TAG_FIRST : '0);
    end
  end

  assign fill_axi_rd_req_valid = req_valid_q;
  assign fill_axi_rd_req = req_q;

  // Write each returned beat into its bank
  assign fill_axi_rd_resp_ready = 1'b1;
  assign resp_fire = axi_fill_rd_resp_valid;
  // The first burst and the rest come back on two IDs, so each keeps its own count
  assign resp_slot = slot_index_t'(axi_fill_rd_resp.tag);
  assign resp_first = (axi_fill_rd_resp.tag & CTX_TAG_FIRST) != '0;
  assign resp_beat = resp_first ? CTX_BEAT_W'(first_q[resp_slot]) :
                                  CTX_BEAT_W'(BURST_BEATS) + CTX_BEAT_W'(rest_q[resp_slot]);
  assign resp_error = axi_fill_rd_resp.resp[1];
  assign resp_final = resp_fire && (head_only_q[resp_slot] ? resp_first : resp_first ?
      ((first_q[resp_slot] == FIRST_W'(BURST_BEATS - 1)) && (rest_q[resp_slot] == REST_W'(REST_BEATS))) :
      ((rest_q[resp_slot] == REST_W'(REST_BEATS - 1)) && (first_q[resp_slot] == FIRST_W'(BURST_BEATS))));

  // Drop the beats of a slot whose entry a save has taken over. The header is dropped only
  // after a write, which brings its own.
  assign fill_bank_valid = resp_fire && !(muted_q[resp_slot] &&
                                          (mute_head_q[resp_slot] ||
                                           (resp_beat != CTX_BEAT_W'(CTX_HDR_BEAT))));
  assign fill_bank_index = resp_beat[BANK_W-1:0];
  assign fill_bank_addr = {entry_q[resp_slot], resp_beat[CTX_BEAT_W-1:BANK_W]};
  assign fill_bank_data = axi_fill_rd_resp.data;

  // Mute a slot from the cycle after a write or drop save of its entry is accepted. A slot
  // that takes its final beat in that cycle is left alone, since it may be given to another
  // entry in the next.
  always_comb begin
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      mute_set[slot] = 1'b0;
      mute_head_set[slot] = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (save_mute_valid[lane] && busy_q[slot] && (entry_q[slot] == save_mute_entry[lane]) &&
            !(resp_final && (resp_slot == slot_index_t'(slot)))) begin
          mute_set[slot] = 1'b1;
          mute_head_set[slot] = save_mute_write[lane];
        end
      end
    end
  end

  // Track each slot, its first and its lowest beat with an error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      first_q <= '0;
      rest_q  <= '0;
      landed_q <= '0;
      error_q <= '0;
      error_beat_q <= '0;
      fail_low_q <= '0;
      muted_q <= '0;
      mute_head_q <= '0;
      head_only_q <= '0;
    end else begin
      muted_q <= muted_q | mute_set;
      mute_head_q <= mute_head_q | mute_head_set;
      if (alloc_fire) begin
        busy_q[free_slot]  <= 1'b1;
        first_q[free_slot] <= '0;
        rest_q[free_slot]  <= '0;
        landed_q[free_slot] <= '0;
        error_q[free_slot] <= 1'b0;
        muted_q[free_slot] <= 1'b0;
        mute_head_q[free_slot] <= 1'b0;
        head_only_q[free_slot] <= alloc_head_only;
      end
      if (resp_fire) begin
        if (resp_first) begin
          first_q[resp_slot] <= first_q[resp_slot] + 1'b1;
        end else begin
          rest_q[resp_slot] <= rest_q[resp_slot] + 1'b1;
        end
        landed_q[resp_slot] <= landed_q[resp_slot] | (CTX_BEATS'(1) << resp_beat);
        if (resp_error) begin
          error_q[resp_slot] <= 1'b1;
          if (!error_q[resp_slot]) begin
            error_beat_q[resp_slot] <= resp_beat;
          end
          if (!error_q[resp_slot] || (resp_beat < fail_low_q[resp_slot])) begin
            fail_low_q[resp_slot] <= resp_beat;
          end
        end
        if (resp_final) begin
          busy_q[resp_slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      entry_q[free_slot] <= alloc_entry;
      flow_q[free_slot]  <= alloc_flow;
    end
  end

  // Report the header as it lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= resp_fire && (resp_beat == CTX_BEAT_W'(CTX_HDR_BEAT));
    end
  end

  always_ff @(posedge clk) begin
    if (resp_fire && (resp_beat == CTX_BEAT_W'(CTX_HDR_BEAT))) begin
      head_entry_q  <= entry_q[resp_slot];
      head_error_q  <= resp_error;
      head_header_q <= axi_fill_rd_resp.data;
    end
  end

  assign fill_head_valid = head_valid_q;
  assign fill_head_entry = head_entry_q;
  assign fill_head_error = head_error_q;
  assign fill_head_header = head_header_q;

  assign slot_busy = busy_q;
  assign slot_entry = entry_q;
  assign slot_landed = landed_q;
  assign slot_error = error_q;
  assign slot_fail_low = fail_low_q;
  assign slot_muted = muted_q;

  // Report the finished fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= resp_final;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_final) begin
      done_entry_q  <= entry_q[resp_slot];
      done_error_q  <= error_q[resp_slot] || resp_error;
      done_flow_q   <= flow_q[resp_slot];
      done_beat_q   <= error_q[resp_slot] ? error_beat_q[resp_slot] : resp_beat;
      done_muted_q  <= muted_q[resp_slot] || mute_set[resp_slot];
      done_fail_low_q <= fail_low_q[resp_slot];
      if (resp_error && (!error_q[resp_slot] || (resp_beat < fail_low_q[resp_slot]))) begin
        done_fail_low_q <= resp_beat;
      end
    end
  end

  // Keep a muted fill's error out of the entry, whose beats in use the save has written. The
  // error is still reported.
  assign fill_done_valid = done_valid_q;
  assign fill_done_entry = done_entry_q;
  assign fill_done_error = done_error_q && !done_muted_q;
  assign fill_done_fail_low = done_fail_low_q;
  assign fill_read_error = done_valid_q && done_error_q;
  assign fill_done_addr = (ctx_base + (AXI_ADDR_W'(done_flow_q) << CTX_SHIFT)) |
                          (AXI_ADDR_W'(done_beat_q) << $clog2(WORD_BYTES));
  assign fill_idle = (busy_q == '0) && !req_valid_q && !done_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The slot FIFO never overflows, a slot is queued once
  logic unused_fill;
  assign unused_fill = ^{issue_count, issue_in_ready, axi_fill_rd_resp.resp[0], axi_fill_rd_resp.last,
                         axi_fill_rd_resp.tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
