// Lane table bank fill

module ppk_rsm_fill
  import ppk_pkg::*;
#(
    localparam int unsigned TABLE_WORDS = IMG_DECODE_BEATS + IMG_PREFILTER_BEATS +
                                        APPROX_LITS * IMG_APPROX_BEATS_PER_LIT,
    localparam int unsigned TABLE_ADDR_W = $clog2(SLOTS * TABLE_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Fill requests
    input  logic          [LANES-1:0] lane_rsm_fill_req_valid,
    output logic          [LANES-1:0] rsm_lane_fill_req_ready,
    input  ppk_fill_req_t [LANES-1:0] lane_rsm_fill_req,

    // Table beats to the lanes
    output logic          [LANES-1:0] rsm_lane_table_wr_valid,
    output ppk_table_wr_t             rsm_lane_table_wr,

    // Resident table reads
    output logic                    fill_table_rd_valid,
    output logic [TABLE_ADDR_W-1:0] fill_table_rd_addr,
    input  logic [      WORD_W-1:0] table_fill_rd_data,

    output logic fill_rsm_busy
);

  localparam int unsigned OFFSET_W = $clog2(TABLE_WORDS);
  localparam int unsigned PREFILTER_FIRST = IMG_DECODE_BEATS;
  localparam int unsigned APPROX_FIRST = IMG_DECODE_BEATS + IMG_PREFILTER_BEATS;

  logic          [       LANES-1:0] arb_grant;
  logic                             arb_advance;
  logic                             grant_valid_q;
  logic          [       LANES-1:0] grant_q;
  logic                             accept;
  ppk_fill_req_t                    accept_req;

  logic                             active_q;
  logic          [       LANES-1:0] lane_q;
  logic                             bank_q;
  logic          [TABLE_ADDR_W-1:0] base_q;
  logic          [    OFFSET_W-1:0] offset_q;

  logic                             read_valid_q;
  logic          [       LANES-1:0] read_lane_q;
  logic                             read_bank_q;
  ppk_table_e                       read_table_q;
  logic          [             7:0] read_addr_q;
  logic                             read_last_q;

  logic          [       LANES-1:0] out_valid_q;
  ppk_table_wr_t                    out_q;

  // Pick a lane one cycle ahead, so ready never follows its own valid
  assign arb_advance = !grant_valid_q && !active_q && (lane_rsm_fill_req_valid != '0);

  ppk_rr_arb #(
      .N(LANES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(lane_rsm_fill_req_valid),
      .advance(arb_advance),
      .grant  (arb_grant)
  );

  assign rsm_lane_fill_req_ready = grant_valid_q ? grant_q : '0;
  assign accept = grant_valid_q && ((grant_q & lane_rsm_fill_req_valid) != '0);

  always_comb begin
    accept_req = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (grant_q[lane]) begin
        accept_req = lane_rsm_fill_req[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_q <= '0;
    end else if (arb_advance) begin
      grant_valid_q <= 1'b1;
      grant_q <= arb_grant;
    end else begin
      grant_valid_q <= 1'b0;
    end
  end

  // Walk the slot's table words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      lane_q   <= '0;
      bank_q   <= 1'b0;
      base_q   <= '0;
      offset_q <= '0;
    end else if (accept) begin
      active_q <= 1'b1;
      lane_q   <= grant_q;
      bank_q   <= accept_req.bank;
      base_q   <= TABLE_ADDR_W'(accept_req.slot) * TABLE_ADDR_W'(TABLE_WORDS);
      offset_q <= '0;
    end else if (active_q) begin
      offset_q <= offset_q + 1'b1;
      if (offset_q == OFFSET_W'(TABLE_WORDS - 1)) begin
        active_q <= 1'b0;
      end
    end
  end

  assign fill_table_rd_valid = active_q;
  assign fill_table_rd_addr  = base_q + TABLE_ADDR_W'(offset_q);

  // Label the beat while the RAM reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_lane_q  <= '0;
      read_bank_q  <= 1'b0;
      read_table_q <= TABLE_DECODE;
      read_addr_q  <= '0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= active_q;
      if (active_q) begin
        read_lane_q <= lane_q;
        read_bank_q <= bank_q;
        read_last_q <= (offset_q == OFFSET_W'(TABLE_WORDS - 1));
        if (offset_q < OFFSET_W'(PREFILTER_FIRST)) begin
          read_table_q <= TABLE_DECODE;
          read_addr_q  <= 8'(offset_q);
        end else if (offset_q < OFFSET_W'(APPROX_FIRST)) begin
          read_table_q <= TABLE_PREFILTER;
          read_addr_q  <= 8'(offset_q - OFFSET_W'(PREFILTER_FIRST));
        end else begin
          read_table_q <= TABLE_APPROX;
          read_addr_q  <= 8'(offset_q - OFFSET_W'(APPROX_FIRST));
        end
      end
    end
  end

  // Register the beat toward the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= read_valid_q ? read_lane_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      out_q.bank <= read_bank_q;
      out_q.table_id <= read_table_q;
      out_q.addr <= read_addr_q;
      out_q.data <= table_fill_rd_data;
      out_q.last <= read_last_q;
    end
  end

  assign rsm_lane_table_wr_valid = out_valid_q;
  assign rsm_lane_table_wr = out_q;
  assign fill_rsm_busy = grant_valid_q || active_q || read_valid_q || (out_valid_q != '0);

endmodule
