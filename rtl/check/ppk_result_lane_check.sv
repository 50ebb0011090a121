// Result packer checker

module ppk_result_lane_check
  import ppk_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 8,
    parameter int unsigned PTR_W = 4
) (
    // A checker watches only the fields it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       clk,
    input logic                       rst_n,
    input logic                       record_step,
    input ppk_match_t                 match_q,
    input logic                       active_q,
    input logic           [TAG_W-1:0] tag_q,
    input logic           [     31:0] written_q,
    input logic           [     31:0] limit_q,
    input logic           [PTR_W-1:0] closed_beats,
    input logic                       track_result_match_valid,
    input ppk_match_group_t           track_result_match,
    input logic           [      1:0] record_index,
    input logic           [      2:0] write_count,
    input logic                       keep,
    input logic                       done_valid_q,
    input ppk_lane_done_t             done_q,
    input logic                       done_post
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic             last_valid_q;
  logic [TAG_W-1:0] last_tag_q;
  logic [POS_W-1:0] last_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_tag_q   <= '0;
      last_pos_q   <= '0;
    end else if (record_step) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= match_q.tag;
      last_pos_q   <= match_q.end_pos;
    end else if (done_post && (done_q.tag == last_tag_q)) begin
      // Forget the job at its end, since its tag can come back with a lower stream offset
      last_valid_q <= 1'b0;
    end
  end

  // Records of one job leave in end-offset order
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_step && last_valid_q && (match_q.tag == last_tag_q)) |->
    (match_q.end_pos >= last_pos_q))
  else $error("match of tag %0d out of end-offset order", match_q.tag);

  // A cycle below the limit writes at least one record, and no more than fit in the open beat
  assert property (@(posedge clk) disable iff (!rst_n)
    (record_step && keep) |-> ((write_count != '0) && ((3'(record_index) + write_count) <= 3'd4)))
  else $error("tag %0d wrote %0d records from record %0d of a beat", match_q.tag, write_count, record_index);

  // Never more records than the limit
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> (written_q <= limit_q))
  else $error("tag %0d wrote past its match limit", tag_q);

  assert property (@(posedge clk) disable iff (!rst_n) closed_beats <= PTR_W'(BUFFER_BEATS))
  else $error("result beat buffer overrun");

  // No match of a job arrives after its end
  assert property (@(posedge clk) disable iff (!rst_n)
    (done_valid_q && track_result_match_valid) |-> (track_result_match.tag != done_q.tag))
  else $error("match of tag %0d after its job end", done_q.tag);

endmodule
