// Lane stream checker

module ppk_lane_check
  import ppk_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_valid,
    input logic                        job_ready,
    input logic            [TAG_W-1:0] job_tag,
    input logic                        cand_valid,
    input logic                        cand_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Positions and tags only
    input ppk_cand_t                   cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input ppk_watermark_t              watermark,
    input logic                        class_valid,
    input logic                        class_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Class bits are not checked here
    input ppk_class_beat_t             class_beat
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                       cand_seen_q;
  logic           [TAG_W-1:0] cand_tag_q;
  logic           [POS_W-1:0] cand_pos_q;
  logic                       class_seen_q;
  logic           [TAG_W-1:0] class_tag_q;
  logic          [MARK_W-1:0] class_next_q;
  logic          [MARK_W-1:0] class_end;
  logic                       job_take;
  ppk_watermark_t             mark_last_q;
  logic                       mark_restart_q;

  // A tag comes back only after its earlier job has completed, so its dispatch to the lane
  // starts a new job of that tag
  assign job_take = job_valid && job_ready;

  // Remember the last item of each stream
  always_comb begin
    class_end = {1'b0, class_beat.pos};
    for (int position = 0; position < LANE_BYTES; position++) begin
      if (class_beat.valid[position]) begin
        class_end = {1'b0, class_beat.pos} + MARK_W'(position) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_seen_q  <= 1'b0;
      cand_tag_q   <= '0;
      cand_pos_q   <= '0;
      class_seen_q <= 1'b0;
      class_tag_q  <= '0;
      class_next_q <= '0;
    end else begin
      if (job_take && (job_tag == cand_tag_q)) begin
        cand_seen_q <= 1'b0;
      end
      if (cand_valid && cand_ready) begin
        cand_seen_q <= 1'b1;
        cand_tag_q  <= cand.tag;
        cand_pos_q  <= cand.pos;
      end
      if (class_valid && class_ready) begin
        class_seen_q <= !class_beat.last;
        class_tag_q  <= class_beat.tag;
        if (class_beat.valid != '0) begin
          class_next_q <= class_end;
        end
      end
    end
  end

  // Candidates in position order within a job
  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && cand_seen_q && (cand.tag == cand_tag_q)) |-> (cand.pos >= cand_pos_q))
  else $error("candidate position went back within a job");

  // Class beats strictly after the previous beat of the job
  assert property (@(posedge clk) disable iff (!rst_n)
    (class_valid && class_seen_q && (class_beat.tag == class_tag_q) && (class_beat.valid != '0)) |->
    ({1'b0, class_beat.pos} >= class_next_q))
  else $error("class position not increasing within a job");

  // Class bytes contiguous from byte 0
  assert property (@(posedge clk) disable iff (!rst_n)
    class_valid |-> ((class_beat.valid & (class_beat.valid + 1'b1)) == '0))
  else $error("class valid bits not contiguous");

  // Let the watermark restart once a new job reuses the tag it shows. The restart ends at
  // the first change or at the new job's first item, whichever comes first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_last_q    <= '0;
      mark_restart_q <= 1'b0;
    end else begin
      mark_last_q <= watermark;
      if (job_take && (job_tag == watermark.tag)) begin
        mark_restart_q <= 1'b1;
      end else if ((watermark != mark_last_q) ||
                   (cand_valid && cand_ready && (cand.tag == watermark.tag))) begin
        mark_restart_q <= 1'b0;
      end
    end
  end

  // Watermark never goes back within a job
  assert property (@(posedge clk) disable iff (!rst_n)
    (!mark_restart_q && (watermark.tag == mark_last_q.tag)) |-> (watermark.pos >= mark_last_q.pos))
  else $error("watermark went back within a job");

  // Every item sent is at or above the watermark shown with it
  assert property (@(posedge clk) disable iff (!rst_n)
    (cand_valid && (cand.tag == watermark.tag)) |-> ({1'b0, cand.pos} >= watermark.pos))
  else $error("candidate below the watermark");

endmodule
