// Lane input buffer checker

module ppk_lane_input_check #(
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned COUNT_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               issue,
    input logic [COUNT_W-1:0] buffered,
    input logic               beat_valid,
    input logic [        2:0] beat_count,
    input logic               beat_last
);

  // The DMA never sends into a full buffer
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (buffered < COUNT_W'(DEPTH)))
  else $error("input buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n) buffered <= COUNT_W'(DEPTH))
  else $error("input buffer count past its depth");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (buffered != '0))
  else $error("input buffer read while empty");

  // Only a job's final beat may carry no byte
  assert property (@(posedge clk) disable iff (!rst_n)
    (beat_valid && (beat_count == '0)) |-> beat_last)
  else $error("empty beat that is not a job's last");

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> (beat_count <= 3'd4))
  else $error("beat wider than the lane");

endmodule
