// Simulation model of the fakeregfile_64x64 macro

module fakeregfile_64x64 (
  input  wire           rclk,
  input  wire           wclk,
  input  wire           ren_in,
  input  wire [5:0]     raddr_in,
  output reg  [63:0]    rdata_out,
  input  wire           wen_in,
  input  wire [5:0]     waddr_in,
  input  wire [63:0]    wdata_in,
  input  wire [63:0]    wmask_in
);

  reg [63:0] memory [0:63];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read with one cycle of latency
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
