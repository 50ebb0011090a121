// FIFO checker

module ppk_fifo_check #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned COUNT_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid,
  input logic               in_ready,
  input logic               out_valid,
  input logic               out_ready,
  input logic [COUNT_W-1:0] count
);

  // Count follows pushes and pops
  assert property (@(posedge clk) disable iff (!rst_n)
    count == $past(count) + COUNT_W'($past(in_valid && in_ready)) -
             COUNT_W'($past(out_valid && out_ready)))
  else $error("FIFO count lost an entry");

  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("FIFO count past depth");

  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !out_valid)
  else $error("FIFO valid while empty");

endmodule
