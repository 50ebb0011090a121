// Approximate matcher checker

module ppk_approx_check
  import ppk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cand_valid,
    input logic                       cand_ready,
    input ppk_cand_t                  cand,
    input ppk_watermark_t             watermark,
    input ppk_watermark_t             early_watermark,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic           [TAG_W-1:0] in_tag,
    input logic                       in_restart,
    input logic                       queue_in_valid,
    input logic                       queue_in_ready,
    input logic                       table_wr_valid,
    input ppk_table_wr_t              table_wr,
    input logic           [      1:0] bank_busy,
    input logic                       replay_valid,
    input logic                       replay_ready,
    input ppk_approx_replay_t         replay_beat,
    input logic                       replay_live,
    input logic                       spare_full,
    input logic           [TAG_W-1:0] spare_tag
);

  logic             last_valid_q;
  logic [TAG_W-1:0] last_tag_q;
  logic [POS_W-1:0] last_pos_q;
  logic             in_take;
  logic             beat_seen_q;
  logic [TAG_W-1:0] beat_tag_q;
  logic             new_job;
  ppk_watermark_t   early_last_q;
  logic             early_restart_q;

  // Beats come job after job, and a tag is reused only after its earlier job has sent every
  // hit, so a restart or a change of tag starts a new job of the beat's tag
  assign in_take = in_valid && in_ready;
  assign new_job = in_take && (in_restart || !beat_seen_q || (in_tag != beat_tag_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_seen_q <= 1'b0;
      beat_tag_q  <= '0;
    end else if (in_take) begin
      beat_seen_q <= 1'b1;
      beat_tag_q  <= in_tag;
    end
  end

  // Hold a replay beat until taken, unless its job has left the lane queue
  assert property (@(posedge clk) disable iff (!rst_n)
    (replay_valid && !replay_ready) |=> (replay_valid || !replay_live))
  else $error("replay beat dropped before ready while its job is queued");

  assert property (@(posedge clk) disable iff (!rst_n)
    (replay_valid && !replay_ready) |=> (!replay_valid || $stable(replay_beat)))
  else $error("replay beat changed before ready");

  // Start a job only from its own replayed tail
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_take && in_restart) |-> (spare_full && (spare_tag == in_tag)))
  else $error("job of tag %0d started without its replayed tail", in_tag);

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

  // Never refill a bank that a queued hit still reads
  assert property (@(posedge clk) disable iff (!rst_n)
    table_wr_valid |-> !bank_busy[table_wr.bank])
  else $error("table write to a bank with approximate hits in flight");

  // Send hits of one job in position order, never below the watermark
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (cand_valid && cand_ready) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= cand.tag;
      last_pos_q   <= cand.pos;
    end else if (new_job && (in_tag == last_tag_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && cand_ready && last_valid_q && (cand.tag == last_tag_q)) |->
        (cand.pos >= last_pos_q))
  else $error("hit position went back");

  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && (cand.tag == watermark.tag)) |-> ({1'b0, cand.pos} >= watermark.pos))
  else $error("approximate watermark passed a hit");

  // Let the early mark restart in the cycle after a new job takes the tag it shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_last_q    <= '0;
      early_restart_q <= 1'b0;
    end else begin
      early_last_q    <= early_watermark;
      early_restart_q <= new_job && (in_tag == early_watermark.tag);
    end
  end

  // Early mark never goes back within a job or passes a hit
  assert property (@(posedge clk) disable iff (!rst_n)
    (!early_restart_q && (early_watermark.tag == early_last_q.tag)) |->
        (early_watermark.pos >= early_last_q.pos))
  else $error("early approximate mark went back within a job");

  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && (cand.tag == early_watermark.tag)) |->
        ({1'b0, cand.pos} >= early_watermark.pos))
  else $error("early approximate mark passed a hit");

endmodule
