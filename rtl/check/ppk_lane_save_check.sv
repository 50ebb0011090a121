// Lane save checker

module ppk_lane_save_check
  import ppk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start_valid,
    input logic                       start_ready,
    input ppk_save_kind_e             job_kind,
    input logic                       job_fits,
    input logic           [TAG_W-1:0] job_tag,
    input logic           [TAG_W-1:0] saving_tag,
    input logic                       busy,
    input logic                       ahead,
    input logic                       ahead_valid,
    input logic                       track_decided,
    input logic                       track_dropped,
    input logic                       result_valid,
    input logic                       result_ready,
    input ppk_lane_done_t             result
);

  logic             fits_q;
  logic             write_q;
  logic             reported_q;
  logic             next_reported_q;
  logic             next_armed_q;
  logic [TAG_W-1:0] next_tag_q;
  logic             report;
  logic             report_current;
  logic             report_next;

  assign report = result_valid && result_ready;
  assign report_current = report && busy && !reported_q && (result.tag == saving_tag);
  assign report_next = report && !report_current && next_armed_q && !next_reported_q &&
                       (result.tag == next_tag_q);

  // Follow the job in the save and the next job reported ahead of its save
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fits_q <= 1'b0;
      write_q <= 1'b0;
      reported_q <= 1'b0;
      next_reported_q <= 1'b0;
      next_armed_q <= 1'b0;
      next_tag_q <= '0;
    end else begin
      if (ahead) begin
        next_armed_q <= 1'b1;
        next_tag_q <= job_tag;
      end
      if (report_current) begin
        reported_q <= 1'b1;
      end
      if (report_next) begin
        next_reported_q <= 1'b1;
      end
      if (start_valid && start_ready) begin
        fits_q <= job_fits;
        write_q <= (job_kind == SAVE_WRITE);
        reported_q <= next_reported_q || report_next;
        next_reported_q <= 1'b0;
        next_armed_q <= 1'b0;
      end
    end
  end

  // A job reported at the take or ahead of it had no entry to drop
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy && write_q && fits_q && track_decided) |-> !track_dropped)
  else $error("save dropped entries of a job reported before its save");

  assert property (@(posedge clk) disable iff (!rst_n)
    ahead |-> ((job_kind != SAVE_WRITE) || job_fits))
  else $error("job reported ahead of its save could drop entries");

  // The ahead register is loaded only when empty
  assert property (@(posedge clk) disable iff (!rst_n) ahead |-> !ahead_valid)
  else $error("ahead report overwritten before it was taken");

  // A report ahead goes only to the job offered next, after the saved job's own report
  assert property (@(posedge clk) disable iff (!rst_n)
    ahead |-> (busy && reported_q && start_valid && !start_ready))
  else $error("job reported ahead out of order");

  // Every job is reported exactly once, in queue order
  assert property (@(posedge clk) disable iff (!rst_n) report |-> (report_current || report_next))
  else $error("job reported twice or out of order");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> reported_q)
  else $error("save ended without reporting its job");

endmodule
