// Verifier lane checker

module ppk_verify_check
  import ppk_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cand_valid,
    input logic                                  cand_ready,
    input ppk_cand_t                             cand,
    input ppk_watermark_t                        lane_watermark,
    input logic           [EVENTS_PER_CYCLE-1:0] event_valid,
    input logic                                  event_ready,
    input ppk_event_t     [EVENTS_PER_CYCLE-1:0] events,
    input ppk_watermark_t                        watermark,
    input logic                                  compare_done,
    input logic           [                 1:0] confirmed,
    input logic           [                 1:0] confirm_new,
    input logic           [                31:0] confirm_pending,
    input logic                                  confirm
);

  logic                       event_taken;
  logic                       last_valid_q;
  logic           [TAG_W-1:0] last_tag_q;
  logic           [POS_W-1:0] last_pos_q;
  logic                       cand_taken;
  logic                       cand_seen_q;
  logic           [TAG_W-1:0] cand_tag_q;
  logic           [POS_W-1:0] cand_pos_q;
  logic                       cand_new_job;
  ppk_watermark_t             lane_last_q;
  logic                       lane_new_job;
  ppk_watermark_t             mark_last_q;
  logic                       mark_restart_q;
  logic           [     32:0] confirm_owed_q;
  logic           [     32:0] confirm_held;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag and end position are ordered
  ppk_event_t                 first_event;
  /* verilator lint_on UNUSEDSIGNAL */

  assign event_taken = event_ready && (event_valid != '0);
  assign first_event = events[0];
  assign cand_taken = cand_valid && cand_ready;

  // A lane sends its jobs one after another and orders each job's items, which its own
  // checker proves. A tag that comes back or an item below the last one of its tag therefore
  // starts a new job, and a tag is reused only after its earlier job has completed.
  assign cand_new_job = cand_taken && cand_seen_q &&
                        ((cand.tag != cand_tag_q) || (cand.pos < cand_pos_q));
  assign lane_new_job = (lane_watermark.tag != lane_last_q.tag) ||
                        (lane_watermark.pos < lane_last_q.pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_seen_q <= 1'b0;
      cand_tag_q  <= '0;
      cand_pos_q  <= '0;
      lane_last_q <= '0;
    end else begin
      lane_last_q <= lane_watermark;
      if (cand_taken) begin
        cand_seen_q <= 1'b1;
        cand_tag_q  <= cand.tag;
        cand_pos_q  <= cand.pos;
      end
    end
  end

  // Lane side of the item handshake
  assert property (@(posedge clk) disable iff (!rst_n) (cand_valid && !cand_ready) |=> cand_valid)
  else $error("candidate valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) (cand_valid && !cand_ready) |=> $stable(
      cand
  ))
  else $error("candidate changed before ready");

  // Hold an event group until the tracker takes it
  assert property (@(posedge clk) disable iff (!rst_n)
    ((event_valid != '0) && !event_ready) |=> ($stable(
      event_valid
  ) && $stable(
      events
  )))
  else $error("event group changed before ready");

  // Fill event slots from slot 0 up
  assert property (@(posedge clk) disable iff (!rst_n) ((event_valid & (event_valid + 1'b1)) == '0))
  else $error("event slots not contiguous");

  // Keep every group at one end position
  for (genvar slot = 1; slot < EVENTS_PER_CYCLE; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
      event_valid[slot] |-> ((events[slot].end_pos == events[0].end_pos) &&
                             (events[slot].tag == events[0].tag)))
    else $error("event group mixes positions");
  end

  // Send events of one job in end position order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (event_taken) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= first_event.tag;
      last_pos_q   <= first_event.end_pos;
    end else if (cand_new_job && (cand.tag == last_tag_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (event_taken && last_valid_q && (first_event.tag == last_tag_q)) |->
        (first_event.end_pos >= last_pos_q))
  else $error("event end position went back");

  // Never pass an event still to be sent
  assert property (@(posedge clk) disable iff (!rst_n)
    ((event_valid != '0) && (first_event.tag == watermark.tag)) |->
        (first_event.end_pos >= watermark.pos))
  else $error("watermark passed an unsent event");

  // Let the watermark restart once the lane starts a new job of the tag it shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_last_q    <= '0;
      mark_restart_q <= 1'b0;
    end else begin
      mark_last_q <= watermark;
      if (lane_new_job && (lane_watermark.tag == watermark.tag)) begin
        mark_restart_q <= 1'b1;
      end else if (watermark != mark_last_q) begin
        mark_restart_q <= 1'b0;
      end
    end
  end

  // The lane's mark is passed through while nothing is in flight, so the restart can show in
  // the cycle the lane starts the job
  assert property (@(posedge clk) disable iff (!rst_n)
    (!mark_restart_q && !(lane_new_job && (lane_watermark.tag == watermark.tag)) &&
     (watermark.tag == mark_last_q.tag)) |-> (watermark.pos >= mark_last_q.pos))
  else $error("watermark went back");

  // Count confirmations from the compare until they are pulsed on the status port
  assign confirm_held = 33'(confirm_pending) + 33'(confirm_new[0]) + 33'(confirm_new[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_owed_q <= '0;
    end else if (compare_done) begin
      confirm_owed_q <= confirm_owed_q + 33'(confirmed[0]) + 33'(confirmed[1]) - 33'(confirm);
    end else begin
      confirm_owed_q <= confirm_owed_q - 33'(confirm);
    end
  end

  // Hold every confirmation either in the register after the compare or in the count
  assert property (@(posedge clk) disable iff (!rst_n) confirm_held == confirm_owed_q)
  else $error("confirmation lost or made up");

endmodule
