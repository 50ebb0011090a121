// Lane save checker

module ppk_lane_save_check
  import ppk_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           start_valid,
    input logic           start_ready,
    input ppk_save_kind_e job_kind,
    input logic           job_fits,
    input logic           busy,
    input logic           track_decided,
    input logic           track_dropped,
    input logic           result_valid,
    input logic           result_ready
);

  logic fits_q;
  logic write_q;
  logic reported_q;

  // Note the job's kind and fit when the save takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_q <= 1'b0;
      write_q <= 1'b0;
      reported_q <= 1'b0;
    end else if (start_valid && start_ready) begin
      fits_q <= job_fits;
      write_q <= (job_kind == SAVE_WRITE);
      reported_q <= 1'b0;
    end else if (result_valid && result_ready) begin
      reported_q <= 1'b1;
    end
  end

  // A job reported at the take had no entry to drop
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy && write_q && fits_q && track_decided) |-> !track_dropped)
  else $error("save dropped entries of a job reported before its save");

  // Every job is reported exactly once, before the save takes the next one
  assert property (@(posedge clk) disable iff (!rst_n)
    (result_valid && result_ready) |-> (busy && !reported_q))
  else $error("job reported twice or outside its save");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> reported_q)
  else $error("save ended without reporting its job");

endmodule
