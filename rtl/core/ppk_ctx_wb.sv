// Context write-back engine

module ppk_ctx_wb
  import ppk_pkg::*;
#(
    parameter int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    parameter int unsigned BANKS = 8,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned BANK_ADDR_W = ENTRY_W + CTX_BEAT_W - BANK_W,
    localparam int unsigned COUNT_W = CTX_BEAT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [AXI_ADDR_W-1:0] ctx_base,

    // Write-back requests
    input  logic               start_valid,
    output logic               start_ready,
    input  logic [ENTRY_W-1:0] start_entry,
    input  logic [ FLOW_W-1:0] start_flow,
    input  logic [COUNT_W-1:0] start_beats,
    input  logic               start_clear_valid,

    // Bank reads
    output logic                               wb_bank_valid,
    output logic [     BANK_W-1:0]             wb_bank_index,
    output logic [BANK_ADDR_W-1:0]             wb_bank_addr,
    input  logic                               bank_wb_grant,
    input  logic [      BANKS-1:0][WORD_W-1:0] bank_read_data,

    // Manager port
    output logic         wb_axi_wr_req_valid,
    input  logic         axi_wb_wr_req_ready,
    output ppk_wr_req_t  wb_axi_wr_req,
    output logic         wb_axi_wr_data_valid,
    input  logic         axi_wb_wr_data_ready,
    output ppk_wr_data_t wb_axi_wr_data,
    input  logic         axi_wb_wr_resp_valid,
    output logic         wb_axi_wr_resp_ready,
    input  ppk_wr_resp_t axi_wb_wr_resp,

    // Progress
    output logic                  read_done_valid,
    output logic [   ENTRY_W-1:0] read_done_entry,
    output logic                  wb_done_valid,
    output logic [   ENTRY_W-1:0] wb_done_entry,
    output logic                  wb_done_error,
    output logic [AXI_ADDR_W-1:0] wb_done_addr,
    output logic                  wb_idle
);

  localparam int unsigned WB_SLOTS = 8;
  localparam int unsigned SLOT_INDEX_W = $clog2(WB_SLOTS);
  localparam int unsigned BURST_BEATS = 256 / WORD_BYTES;
  localparam int unsigned BURST_BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned BURSTS_W = CTX_BEAT_W - BURST_BEAT_W + 1;
  localparam int unsigned BURST_INDEX_W = CTX_BEAT_W - BURST_BEAT_W;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned CTX_SHIFT = 10;
  localparam int unsigned BURST_SHIFT = 8;

  typedef logic [SLOT_INDEX_W-1:0] slot_index_t;

  // Slots wait for the responses of their bursts
  logic         [            WB_SLOTS-1:0]               busy_q;
  logic         [            WB_SLOTS-1:0][ ENTRY_W-1:0] slot_entry_q;
  logic         [            WB_SLOTS-1:0][BURSTS_W-1:0] bursts_q;
  logic         [            WB_SLOTS-1:0]               error_q;
  logic         [            WB_SLOTS-1:0][  FLOW_W-1:0] slot_flow_q;
  logic         [            WB_SLOTS-1:0][BURST_INDEX_W-1:0] answered_q;
  logic         [            WB_SLOTS-1:0][BURST_INDEX_W-1:0] error_burst_q;
  slot_index_t                                           free_slot;
  logic                                                  free_any;
  logic                                                  start_fire;

  // Reader state
  logic                                                  active_q;
  logic         [             ENTRY_W-1:0]               entry_q;
  slot_index_t                                           slot_q;
  logic         [             COUNT_W-1:0]               beat_q;
  logic         [             COUNT_W-1:0]               beats_q;
  logic                                                  clear_valid_q;
  logic         [              FLOW_W-1:0]               flow_q;
  logic         [          AXI_ADDR_W-1:0]               addr;
  logic                                                  burst_start;
  logic                                                  beat_last;
  logic                                                  read_fire;
  logic                                                  inflight_q;
  logic         [              BANK_W-1:0]               inflight_bank_q;
  logic                                                  inflight_last_q;
  logic                                                  inflight_clear_q;
  logic                                                  read_done_q;
  logic         [             ENTRY_W-1:0]               read_done_entry_q;

  logic                                                  data_push;
  logic                                                  data_in_ready;
  ppk_wr_data_t                                          data_in;
  logic         [$clog2(DATA_DEPTH+1)-1:0]               data_count;
  logic                                                  req_push;
  logic                                                  req_in_ready;
  ppk_wr_req_t                                           req_in;
  logic         [ $clog2(REQ_DEPTH+1)-1:0]               req_count;
  logic         [             COUNT_W-1:0]               beats_left;

  logic                                                  resp_fire;
  slot_index_t                                           resp_slot;
  logic                                                  resp_final;
  logic                                                  done_valid_q;
  logic         [             ENTRY_W-1:0]               done_entry_q;
  logic                                                  done_error_q;
  logic         [              FLOW_W-1:0]               done_flow_q;
  logic         [       BURST_INDEX_W-1:0]               done_burst_q;

  // Find a free slot
  always_comb begin
    free_slot = '0;
    free_any  = 1'b0;
    for (int slot = WB_SLOTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_slot = slot_index_t'(slot);
        free_any  = 1'b1;
      end
    end
  end

  assign start_ready = !active_q && free_any;
  assign start_fire = start_valid && start_ready;

  // Read beats in order while the data FIFO has room
  assign burst_start = (beat_q[BURST_BEAT_W-1:0] == '0);
  assign beat_last = (beat_q == beats_q - 1'b1);
  assign wb_bank_valid = active_q &&
                         ((32'(data_count) + 32'(inflight_q)) < DATA_DEPTH) &&
                         (!burst_start || req_in_ready);
  assign wb_bank_index = beat_q[BANK_W-1:0];
  assign wb_bank_addr = {entry_q, beat_q[CTX_BEAT_W-1:BANK_W]};
  assign read_fire = wb_bank_valid && bank_wb_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      inflight_q <= 1'b0;
      read_done_q <= 1'b0;
    end else begin
      if (start_fire) begin
        active_q <= 1'b1;
      end else if (read_fire && beat_last) begin
        active_q <= 1'b0;
      end
      inflight_q  <= read_fire;
      read_done_q <= read_fire && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      entry_q <= start_entry;
      slot_q <= free_slot;
      beat_q <= '0;
      beats_q <= start_beats;
      clear_valid_q <= start_clear_valid;
      flow_q <= start_flow;
    end else if (read_fire) begin
      beat_q <= beat_q + 1'b1;
    end
    if (read_fire) begin
      inflight_bank_q  <= wb_bank_index;
      inflight_last_q  <= beat_last || (beat_q[BURST_BEAT_W-1:0] == '1);
      inflight_clear_q <= clear_valid_q && (beat_q == '0);
    end
    if (read_fire && beat_last) begin
      read_done_entry_q <= entry_q;
    end
  end

  assign read_done_valid = read_done_q;
  assign read_done_entry = read_done_entry_q;

  // Request each burst as its first beat is read
  assign beats_left = beats_q - beat_q;
  assign req_push = read_fire && burst_start;
  assign addr = ctx_base + (AXI_ADDR_W'(flow_q) << CTX_SHIFT);
  assign req_in.addr = addr | (AXI_ADDR_W'(beat_q[CTX_BEAT_W-1:BURST_BEAT_W]) << BURST_SHIFT);
  assign req_in.len = (beats_left > COUNT_W'(BURST_BEATS)) ? 8'(BURST_BEATS - 1) :
                                                             8'(beats_left - 1'b1);
  assign req_in.tag = CLIENT_TAG_W'(slot_q);

  ppk_fifo #(
      .WIDTH($bits(ppk_wr_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(wb_axi_wr_req_valid),
      .out_ready(axi_wb_wr_req_ready),
      .out_data (wb_axi_wr_req),
      .count    (req_count)
  );

  // Collect read data, an invalidated header goes out with valid low
  assign data_push = inflight_q;
  always_comb begin
    data_in.data = bank_read_data[inflight_bank_q];
    if (inflight_clear_q) begin
      data_in.data[0] = 1'b0;
    end
    data_in.strb = '1;
    data_in.last = inflight_last_q;
  end

  ppk_fifo #(
      .WIDTH($bits(ppk_wr_data_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push),
      .in_ready (data_in_ready),
      .in_data  (data_in),
      .out_valid(wb_axi_wr_data_valid),
      .out_ready(axi_wb_wr_data_ready),
      .out_data (wb_axi_wr_data),
      .count    (data_count)
  );

  // Count write responses per slot, and keep the burst of the first error response
  assign wb_axi_wr_resp_ready = 1'b1;
  assign resp_fire = axi_wb_wr_resp_valid;
  assign resp_slot = slot_index_t'(axi_wb_wr_resp.tag);
  assign resp_final = resp_fire && (bursts_q[resp_slot] == BURSTS_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      bursts_q <= '0;
      error_q  <= '0;
      answered_q <= '0;
      error_burst_q <= '0;
    end else begin
      if (start_fire) begin
        busy_q[free_slot] <= 1'b1;
        bursts_q[free_slot] <= BURSTS_W'((start_beats + COUNT_W'(BURST_BEATS - 1)) >> BURST_BEAT_W);
        error_q[free_slot] <= 1'b0;
        answered_q[free_slot] <= '0;
      end
      if (resp_fire) begin
        bursts_q[resp_slot] <= bursts_q[resp_slot] - 1'b1;
        answered_q[resp_slot] <= answered_q[resp_slot] + 1'b1;
        if (axi_wb_wr_resp.resp != AXI_RESP_OKAY) begin
          error_q[resp_slot] <= 1'b1;
          if (!error_q[resp_slot]) begin
            error_burst_q[resp_slot] <= answered_q[resp_slot];
          end
        end
        if (resp_final) begin
          busy_q[resp_slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fire) begin
      slot_entry_q[free_slot] <= start_entry;
      slot_flow_q[free_slot]  <= start_flow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= resp_final;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_final) begin
      done_entry_q <= slot_entry_q[resp_slot];
      done_error_q <= error_q[resp_slot] || (axi_wb_wr_resp.resp != AXI_RESP_OKAY);
      done_flow_q  <= slot_flow_q[resp_slot];
      done_burst_q <= error_q[resp_slot] ? error_burst_q[resp_slot] : answered_q[resp_slot];
    end
  end

  assign wb_done_valid = done_valid_q;
  assign wb_done_entry = done_entry_q;
  assign wb_done_error = done_error_q;
  assign wb_done_addr = (ctx_base + (AXI_ADDR_W'(done_flow_q) << CTX_SHIFT)) |
                        (AXI_ADDR_W'(done_burst_q) << BURST_SHIFT);
  assign wb_idle = !active_q && (busy_q == '0) && !inflight_q && !wb_axi_wr_data_valid &&
                   !wb_axi_wr_req_valid && !done_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Credits keep the data FIFO from overflowing
  logic unused_wb;
  assign unused_wb = ^{data_in_ready, req_count, axi_wb_wr_resp.tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
