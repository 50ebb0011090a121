// Valid-ready handshake checker

module ppk_handshake_check #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic [WIDTH-1:0] data
);

  // Hold valid and data until taken
  property valid_held;
    @(posedge clk) disable iff (!rst_n) (valid && !ready) |=> valid;
  endproperty

  property data_held;
    @(posedge clk) disable iff (!rst_n) (valid && !ready) |=> $stable(data);
  endproperty

  assert property (valid_held)
  else $error("valid dropped before ready");

  assert property (data_held)
  else $error("data changed before ready");

  // Keep control known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, ready}))
  else $error("valid or ready unknown");

endmodule
