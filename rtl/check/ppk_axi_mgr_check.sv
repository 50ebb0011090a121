// AXI manager checker

module ppk_axi_mgr_check
  import ppk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            arvalid,
    input logic                            arready,
    input logic           [  AXI_ID_W-1:0] arid,
    input logic           [AXI_ADDR_W-1:0] araddr,
    input logic           [           7:0] arlen,
    input logic                            awvalid,
    input logic                            awready,
    input logic           [  AXI_ID_W-1:0] awid,
    input logic           [AXI_ADDR_W-1:0] awaddr,
    input logic           [           7:0] awlen,
    input logic                            wvalid,
    input logic                            wready,
    input logic                            wlast,
    input logic                            rready,
    input logic                            bready,
    input ppk_chan_beat_t                  chan_beat
);

  localparam int unsigned BURST_BYTES_MAX = 256;

  ppk_handshake_check #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + 8)
  ) u_ar_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({arid, araddr, arlen})
  );

  ppk_handshake_check #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + 8)
  ) u_aw_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awid, awaddr, awlen})
  );

  ppk_handshake_check #(
      .WIDTH(1)
  ) u_w_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data (wlast)
  );

  // Keep bursts inside one 256-byte window of whole beats
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> (araddr[4:0] == '0) &&
                ((32'(araddr[7:0]) + (32'(arlen) + 1) * WORD_BYTES) <= BURST_BYTES_MAX))
  else $error("read burst crosses a 256-byte boundary or is unaligned");

  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> (awaddr[4:0] == '0) &&
                ((32'(awaddr[7:0]) + (32'(awlen) + 1) * WORD_BYTES) <= BURST_BYTES_MAX))
  else $error("write burst crosses a 256-byte boundary or is unaligned");

  // Mark at most one beat a channel each cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      chan_beat.rd
  ) && $onehot0(
      chan_beat.wr
  ))
  else $error("more than one data beat marked on one channel");

  // Keep every output quiet in reset
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else $error("AXI valid or ready high in reset");

endmodule
