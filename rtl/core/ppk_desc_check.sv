// Descriptor checks

module ppk_desc_check
  import ppk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          check_advance,
    input  logic                          desc_valid,
    input  logic             [RING_W-1:0] desc_ring,
    input  ppk_desc_t                     desc,
    input  ppk_slot_status_t [ SLOTS-1:0] rsm_all_slot_status,
    output ppk_slot_ref_t                 ring_rsm_ref_inc,
    output logic                          job_valid,
    output ppk_job_t                      job
);

  localparam int unsigned TOTAL_W = 18;
  localparam logic [TOTAL_W-1:0] MAX_LENGTH = TOTAL_W'(MAX_JOB_BYTES);
  localparam logic [MARK_W-1:0] OFFSET_LIMIT = {1'b1, {POS_W{1'b0}}};

  // First stage
  logic                                  structure_valid_q;
  ppk_desc_t                             structure_desc_q;
  logic             [  RING_W-1:0]       structure_ring_q;
  logic                                  flow_bad_q;
  logic                                  segments_bad_q;
  logic                                  length_bad_q;
  logic             [ TOTAL_W-1:0]       total_q;
  logic             [SEGMENTS-1:0][15:0] segment_length;
  logic                                  segments_bad;
  logic             [ TOTAL_W-1:0]       total;

  // Second stage
  logic             [  MARK_W-1:0]       offset_end;
  logic                                  offset_bad;
  logic             [  SLOT_W-1:0]       slot_index;
  ppk_slot_status_t                      slot_status;
  logic                                  slot_bad;
  logic                                  epoch_bad;
  ppk_reason_e                           reason;
  logic                                  job_valid_q;
  ppk_job_t                              job_q;

  // The reserved byte, the unused flags and the slot count and error are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  unused_fields;
  assign unused_fields = ^{structure_desc_q.reserved, structure_desc_q.flags[7:2],
                           slot_status.count, slot_status.error};
  /* verilator lint_on UNUSEDSIGNAL */

  // Check segment use and sum the lengths
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    assign segment_length[segment] = desc.seg[segment].len;
  end

  always_comb begin
    segments_bad = (segment_length[0] == '0);
    total = TOTAL_W'(segment_length[0]);
    for (int segment = 1; segment < SEGMENTS; segment++) begin
      if ((segment_length[segment] != '0) && (segment_length[segment-1] == '0)) begin
        segments_bad = 1'b1;
      end
      total = total + TOTAL_W'(segment_length[segment]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      structure_valid_q <= 1'b0;
    end else if (check_advance) begin
      structure_valid_q <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_advance && desc_valid) begin
      structure_desc_q <= desc;
      structure_ring_q <= desc_ring;
      flow_bad_q <= (desc.flow_id[31:FLOW_W] != '0);
      segments_bad_q <= segments_bad;
      length_bad_q <= (total > MAX_LENGTH);
      total_q <= total;
    end
  end

  // Check offset, slot and epoch
  assign offset_end = {1'b0, structure_desc_q.stream_offset} + MARK_W'(total_q);
  assign offset_bad = (offset_end > OFFSET_LIMIT);
  assign slot_index = structure_desc_q.slot[SLOT_W-1:0];
  assign slot_status = rsm_all_slot_status[slot_index];
  assign slot_bad = (structure_desc_q.slot[7:SLOT_W] != '0) || (slot_status.state != SLOT_ACTIVE);
  assign epoch_bad = (structure_desc_q.epoch != slot_status.epoch);

  // Take the first failing reason
  always_comb begin
    if (flow_bad_q) begin
      reason = REASON_FLOW;
    end else if (segments_bad_q) begin
      reason = REASON_SEGMENTS;
    end else if (length_bad_q) begin
      reason = REASON_LENGTH;
    end else if (offset_bad) begin
      reason = REASON_OFFSET;
    end else if (slot_bad) begin
      reason = REASON_SLOT;
    end else if (epoch_bad) begin
      reason = REASON_EPOCH;
    end else begin
      reason = REASON_NONE;
    end
  end

  // Take the slot reference in the cycle the slot state is sampled
  assign ring_rsm_ref_inc.valid = structure_valid_q && check_advance && (reason == REASON_NONE);
  assign ring_rsm_ref_inc.slot  = slot_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (check_advance) begin
      job_valid_q <= structure_valid_q;
    end
  end

  // Build the job
  always_ff @(posedge clk) begin
    if (check_advance && structure_valid_q) begin
      job_q.tag <= '0;
      job_q.lane <= '0;
      job_q.malformed <= (reason != REASON_NONE);
      job_q.reason <= reason;
      job_q.ring <= structure_ring_q;
      job_q.cookie <= structure_desc_q.cookie;
      job_q.flow_id <= structure_desc_q.flow_id[FLOW_W-1:0];
      job_q.slot <= slot_index;
      job_q.epoch <= structure_desc_q.epoch;
      job_q.flow_start <= structure_desc_q.flags[DESC_FLAG_FLOW_START];
      job_q.flow_end <= structure_desc_q.flags[DESC_FLAG_FLOW_END];
      job_q.stream_offset <= structure_desc_q.stream_offset;
      job_q.length <= LEN_W'(total_q);
      job_q.seg <= structure_desc_q.seg;
      job_q.result_addr <= structure_desc_q.result_addr;
      job_q.result_capacity <= structure_desc_q.result_capacity;
    end
  end

  assign job_valid = job_valid_q;
  assign job = job_q;

endmodule
