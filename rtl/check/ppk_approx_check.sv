// Approximate matcher checker

module ppk_approx_check
  import ppk_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           cand_valid,
    input logic           cand_ready,
    input ppk_cand_t      cand,
    input ppk_watermark_t watermark,
    input logic           queue_in_valid,
    input logic           queue_in_ready
);

  logic             last_valid_q;
  logic [TAG_W-1:0] last_tag_q;
  logic [POS_W-1:0] last_pos_q;

  // Hold a hit until taken
  assert property (@(posedge clk) disable iff (!rst_n) (cand_valid && !cand_ready) |=> cand_valid)
  else $error("hit valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) (cand_valid && !cand_ready) |=> $stable(
      cand
  ))
  else $error("hit changed before ready");

  // Never push a beat into a full queue
  assert property (@(posedge clk) disable iff (!rst_n) queue_in_valid |-> queue_in_ready)
  else $error("hit queue overflow");

  // Send hits of one job in position order, never below the watermark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (cand_valid && cand_ready) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= cand.tag;
      last_pos_q   <= cand.pos;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && cand_ready && last_valid_q && (cand.tag == last_tag_q)) |->
        (cand.pos >= last_pos_q))
  else $error("hit position went back");

  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && (cand.tag == watermark.tag)) |-> (cand.pos >= watermark.pos))
  else $error("approximate watermark passed a hit");

endmodule
