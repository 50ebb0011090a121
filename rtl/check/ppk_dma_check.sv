// Payload DMA checker

module ppk_dma_check
  import ppk_pkg::*;
#(
    parameter int unsigned OUTSTANDING_W = 6,
    parameter int unsigned RESERVE_W = 8
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic         [OUTSTANDING_W-1:0]                outstanding,
    input logic         [        LANES-1:0][RESERVE_W-1:0] reserve,
    input logic                                            rd_req_valid,
    input logic                                            rd_req_ready,
    input ppk_rd_req_t                                     rd_req,
    input logic         [        LANES-1:0]                payload_valid,
    input logic         [        LANES-1:0]                payload_ready,
    input ppk_payload_t [        LANES-1:0]                payload,
    input logic         [        LANES-1:0]                walk_active,
    input logic         [        LANES-1:0]                walk_end_here,
    input logic         [        LANES-1:0]                walk_split
);

  localparam int unsigned MAX_OUTSTANDING = 32;

  ppk_handshake_check #(
      .WIDTH($bits(ppk_rd_req_t))
  ) u_rd_req_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_req_valid),
      .ready(rd_req_ready),
      .data (rd_req)
  );

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(MAX_OUTSTANDING))
  else $error("more than 32 payload reads outstanding");

  // Keep every read inside its 256-byte block
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid |-> (32'(rd_req.addr[7:5]) + 32'(rd_req.len)) <= 7)
  else $error("payload read crosses a 256-byte block");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Cut a job's last beat off only in the block where its segment ends
    assert property (@(posedge clk) disable iff (!rst_n)
      (walk_active[lane] && walk_split[lane]) |-> walk_end_here[lane])
    else $error("lane %0d walker splits the last beat outside the segment's last block", lane);

    ppk_handshake_check #(
        .WIDTH($bits(ppk_payload_t))
    ) u_payload_check (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(payload_valid[lane]),
        .ready(payload_ready[lane]),
        .data (payload[lane])
    );

    // Reservation keeps the lane input buffer from overflowing
    assert property (@(posedge clk) disable iff (!rst_n)
      reserve[lane] <= RESERVE_W'(INPUT_BUFFER_BEATS))
    else $error("lane %0d reservation past the input buffer", lane);

    // Keep the bytes of a beat inside it and error beats empty
    assert property (@(posedge clk) disable iff (!rst_n)
      payload_valid[lane] |-> (32'(payload[lane].first) + 32'(payload[lane].count)) <= WORD_BYTES)
    else $error("lane %0d payload bytes past the beat", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
      (payload_valid[lane] && payload[lane].error) |-> payload[lane].last &&
                                                       (payload[lane].count == '0))
    else $error("lane %0d error beat is not an empty last beat", lane);
  end

endmodule
