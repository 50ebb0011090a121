// Lane job order and state checker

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
    input logic                             save_finished,

    // Lane state and the causes it is formed from
    input logic                             perf_scan,
    input logic                             perf_replay,
    input logic                             perf_running,
    input logic                             perf_held,
    input logic                             perf_hold_verifier,
    input logic                             perf_hold_history,
    input logic                             perf_hold_tracker,
    input logic                             perf_mark_wait,
    input logic                             perf_event_wait,
    input ppk_lane_state_e                  state
);

  logic held;

  assign held = perf_running && perf_held && !perf_scan && !perf_replay && (count != '0);

  assert property (@(posedge clk) disable iff (!rst_n) count <= 2'(LANE_QUEUE))
  else $error("lane holds more jobs than its queue");

  // The tracker finishes jobs in lane order
  assert property (@(posedge clk) disable iff (!rst_n)
    track_done_valid |-> (entry_valid[verify_entry] && (track_done.tag == entry_tag[verify_entry])))
  else $error("tracker done for a job other than the oldest unfinished one");

  assert property (@(posedge clk) disable iff (!rst_n) save_finished |-> (count != '0))
  else $error("job retired with none queued");

  // Exactly one of the nine states
  assert property (@(posedge clk) disable iff (!rst_n) 32'(state) < LANE_STATES)
  else $error("lane state %0d", state);

  // The state trails its causes by two cycles, the verifier's by one and the tracker's mark wait,
  // seen through its class FIFO, by two
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == LANE_VERIFIER) |-> $past(held, 2))
  else $error("verifier state without a held beat");

  assert property (@(posedge clk) disable iff (!rst_n)
    $past(held && (perf_hold_verifier || perf_hold_history), 2) && !$past(perf_event_wait)
    |-> (state == LANE_VERIFIER))
  else $error("beat held by the verifier or the history window counted as state %0d", state);

  assert property (@(posedge clk) disable iff (!rst_n)
    $past(held && !perf_hold_verifier && !perf_hold_history && perf_hold_tracker, 2) &&
    !$past(perf_mark_wait, 2) |-> (state == LANE_TRACKER))
  else $error("beat held only by the tracker counted as state %0d", state);

  assert property (@(posedge clk) disable iff (!rst_n)
    $past(held && perf_hold_tracker, 2) && $past(perf_mark_wait, 2) && !$past(perf_event_wait)
    |-> (state == LANE_VERIFIER))
  else $error("beat held by a tracker waiting for the mark counted as state %0d", state);

  assert property (@(posedge clk) disable iff (!rst_n)
    $past(held && (perf_hold_verifier || perf_hold_history || perf_hold_tracker), 2) &&
    $past(perf_event_wait) |-> (state == LANE_TRACKER))
  else $error("beat held behind the tracker's event FIFO counted as state %0d", state);

endmodule
