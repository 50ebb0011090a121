// Dispatcher checker

module ppk_dispatch_check
  import ppk_pkg::*;
#(
    localparam int unsigned CRING_INDEX_W = 16
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       ring_dispatch_desc_valid,
    input logic                                       dispatch_ring_desc_ready,
    input ppk_job_t                                   ring_dispatch_desc,
    input logic     [   LANES-1:0]                    dispatch_lane_job_valid,
    input logic     [   LANES-1:0]                    lane_dispatch_job_ready,
    input ppk_job_t                                   dispatch_all_job,
    input logic                                       dispatch_dma_job_valid,
    input logic                                       dma_dispatch_job_ready,
    input logic                                       dispatch_ctx_load_valid,
    input logic                                       ctx_dispatch_load_ready,
    input logic                                       dispatch_result_job_valid,
    input logic                                       result_dispatch_job_ready,
    input logic                                       result_dispatch_release_valid,
    input logic     [   TAG_W-1:0]                    result_dispatch_release_tag,
    input logic     [   RINGS-1:0]                    dispatch_ring_window_pop,
    input logic                                       insert,
    input logic     [  RING_W-1:0]                    insert_ring,
    input logic     [   RINGS-1:0]                    window_full,
    input logic                                       pick,
    input logic     [   RINGS-1:0]                    grant,
    input logic     [   RINGS-1:0][CRING_INDEX_W-1:0] cring_outstanding,
    input logic     [   RINGS-1:0][CRING_INDEX_W-1:0] cring_mask,
    input logic     [   RINGS-1:0]                    reserve_pending_q,
    input logic     [JOB_TAGS-1:0]                    tag_busy_q,
    input logic     [JOB_TAGS-1:0][       FLOW_W-1:0] tag_flow_q
);

  // Only the routing fields of the dispatched job are checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^dispatch_all_job;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor input
  ppk_handshake_check #(
      .WIDTH($bits(ppk_job_t))
  ) u_desc_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ring_dispatch_desc_valid),
      .ready(dispatch_ring_desc_ready),
      .data (ring_dispatch_desc)
  );

  assert property (@(posedge clk) disable iff (!rst_n)
    (ring_dispatch_desc_valid && dispatch_ring_desc_ready) |-> !window_full[insert_ring])
  else $error("descriptor for a full window");

  assert property (@(posedge clk) disable iff (!rst_n) insert |-> ring_dispatch_desc_valid)
  else $error("insert without a descriptor");

  // Fork rule
  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_result_job_valid |-> result_dispatch_job_ready)
  else $error("result valid without ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_dma_job_valid |-> (dma_dispatch_job_ready && ctx_dispatch_load_ready &&
                                dispatch_result_job_valid && dispatch_ctx_load_valid &&
                                ((dispatch_lane_job_valid & lane_dispatch_job_ready) != '0)))
  else $error("lane job fork incomplete");

  assert property (@(posedge clk) disable iff (!rst_n)
    (dispatch_ctx_load_valid == dispatch_dma_job_valid) &&
    ((dispatch_lane_job_valid != '0) == dispatch_dma_job_valid))
  else $error("fork valids differ");

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_dma_job_valid |-> (dispatch_lane_job_valid ==
                                (LANES'(1) << dispatch_all_job.lane)))
  else $error("lane valid does not match the job's lane");

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_result_job_valid |-> (dispatch_all_job.malformed != dispatch_dma_job_valid))
  else $error("malformed job sent to a lane, or lane job left out");

  // One dispatch per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      dispatch_lane_job_valid
  ) && $onehot0(
      grant
  ) && $onehot0(
      dispatch_ring_window_pop
  ))
  else $error("more than one dispatch in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_result_job_valid |-> tag_busy_q[dispatch_all_job.tag])
  else $error("job dispatched on a free tag");

  assert property (@(posedge clk) disable iff (!rst_n)
    result_dispatch_release_valid |-> tag_busy_q[result_dispatch_release_tag])
  else $error("release of a free tag");

  // Exclusive flows
  for (genvar first = 0; first < JOB_TAGS; first++) begin : g_first
    for (genvar second = first + 1; second < JOB_TAGS; second++) begin : g_second
      assert property (@(posedge clk) disable iff (!rst_n)
        !(tag_busy_q[first] && tag_busy_q[second] && (tag_flow_q[first] == tag_flow_q[second])))
      else $error("tags %0d and %0d hold one flow", first, second);
    end
  end

  // Completion entry reservations
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n)
      (pick && grant[ring]) |-> (cring_outstanding[ring] < cring_mask[ring]))
    else $error("ring %0d reserved past its size", ring);

    // A pending reservation is the last cycle's pick of the ring
    assert property (@(posedge clk) disable iff (!rst_n)
      reserve_pending_q[ring] |-> dispatch_ring_window_pop[ring])
    else $error("ring %0d reserved without a pick", ring);
  end

endmodule
