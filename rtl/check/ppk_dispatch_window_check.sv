// Dispatch window checker

module ppk_dispatch_window_check
  import ppk_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(WINDOW)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           insert_valid,
    input logic                           window_full,
    input logic                           pick_valid,
    input logic [INDEX_W-1:0]             candidate_index_q,
    input logic [ WINDOW-1:0]             valid_q,
    input logic [ WINDOW-1:0]             busy_q,
    input logic [ WINDOW-1:0][FLOW_W-1:0] flow_q,
    input logic [ WINDOW-1:0][WINDOW-1:0] older_q
);

  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> !window_full)
  else $error("insert into a full window");

  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> (valid_q[candidate_index_q] && !busy_q[candidate_index_q]))
  else $error("picked entry not valid or busy");

  // The picked job is the oldest of its flow in the window
  for (genvar entry = 0; entry < WINDOW; entry++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> !(valid_q[entry] && older_q[candidate_index_q][entry] &&
                       (flow_q[entry] == flow_q[candidate_index_q])))
    else $error("picked job overtakes entry %0d of its flow", entry);

    // Ages form a strict order
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[entry] |-> !older_q[entry][entry])
    else $error("entry %0d older than itself", entry);
  end

endmodule
