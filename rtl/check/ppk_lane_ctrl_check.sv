// Lane job order checker

module ppk_lane_ctrl_check
  import ppk_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic            [1:0]            count,
    input logic                             verify_entry,
    input logic            [1:0]            entry_valid,
    input logic            [1:0][TAG_W-1:0] entry_tag,
    input logic                             track_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the tag is checked
    input ppk_track_done_t                  track_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             save_finished
);

  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'(LANE_QUEUE))
  else $error("lane holds more jobs than its queue");

  // The tracker finishes jobs in lane order
  assert property (@(posedge clk) disable iff (!rst_n)
    track_done_valid |-> (entry_valid[verify_entry] && (track_done.tag == entry_tag[verify_entry])))
  else $error("tracker done for a job other than the oldest unfinished one");

  assert property (@(posedge clk) disable iff (!rst_n) save_finished |-> (count != '0))
  else $error("job retired with none queued");

endmodule
