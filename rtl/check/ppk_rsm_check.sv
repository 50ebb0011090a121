// Ruleset manager checker

module ppk_rsm_check
  import ppk_pkg::*;
(
    // A checker watches only the fields it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk,
    input logic                         rst_n,
    input logic                         load_accept,
    input logic                         cmd_in_ready,
    input logic                         load_busy,
    input logic                         axi_rsm_rd_resp_valid,
    input logic                         load_table_wr_valid,
    input logic                         fill_table_rd_valid,
    input logic             [LANES-1:0] rsm_lane_table_wr_valid,
    input logic             [LANES-1:0] rsm_lane_fill_req_ready,
    input ppk_slot_status_t [SLOTS-1:0] rsm_all_slot_status,
    input ppk_slot_layout_t [SLOTS-1:0] rsm_verify_layout
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The load queue holds one entry per loading slot
  assert property (@(posedge clk) disable iff (!rst_n) load_accept |-> cmd_in_ready)
  else $error("load queue refused a command");

  // Image data arrives only for a running load
  assert property (@(posedge clk) disable iff (!rst_n) axi_rsm_rd_resp_valid |-> load_busy)
  else $error("image data with no load running");

  // One lane takes each table beat, one fill is granted at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsm_lane_table_wr_valid))
  else $error("table beat sent to two lanes");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsm_lane_fill_req_ready))
  else $error("two fills granted at once");

  // Fills hold the table port; a load write waits
  assert property (@(posedge clk) disable iff (!rst_n)
    (load_table_wr_valid && fill_table_rd_valid) |=> load_table_wr_valid)
  else $error("table write dropped while a fill read");

  // Check that no bucket has two classes and every present class has one
  function automatic logic buckets_sound(input ppk_slot_layout_t layout);
    ppk_index_class_t               one;
    logic             [BUCKETS-1:0] taken;
    logic                           sound;
    taken = '0;
    sound = 1'b1;
    for (int cls = 0; cls < LEN_CLASSES; cls++) begin
      one = layout.index_class[cls];
      if (((taken & one.buckets) != '0) || (one.present && (one.buckets == '0))) begin
        sound = 1'b0;
      end
      taken = taken | one.buckets;
    end
    return sound;
  endfunction

  // The verifier sees a layout exactly while jobs can hold the slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
      rsm_verify_layout[slot].active ==
      ((rsm_all_slot_status[slot].state == SLOT_ACTIVE) ||
       (rsm_all_slot_status[slot].state == SLOT_DRAINING)))
    else $error("slot %0d layout out of step with its state", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
      rsm_verify_layout[slot].active |-> buckets_sound(
        rsm_verify_layout[slot]
    ))
    else $error("slot %0d gives a bucket to two classes or a present class none", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
      (rsm_all_slot_status[slot].state == SLOT_ACTIVE) &&
      ($past(
        rsm_all_slot_status[slot].state
    ) == SLOT_LOADING) |-> (rsm_all_slot_status[slot].epoch == $past(
        rsm_all_slot_status[slot].epoch
    ) + 1'b1))
    else $error("slot %0d loaded without a new epoch", slot);
  end

endmodule
