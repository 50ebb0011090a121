// Result writer checker

module ppk_result_check
  import ppk_pkg::*;
(
    // A checker watches only the fields it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    dispatch_result_job_valid,
    input logic                                    result_dispatch_job_ready,
    input ppk_job_t                                dispatch_all_job,
    input logic                                    result_dispatch_release_valid,
    input logic          [   TAG_W-1:0]            result_dispatch_release_tag,
    input ppk_slot_ref_t                           result_rsm_ref_dec,
    input logic                                    result_axi_wr_req_valid,
    input logic                                    axi_result_wr_req_ready,
    input ppk_wr_req_t                             result_axi_wr_req,
    input logic                                    result_axi_wr_data_valid,
    input logic                                    axi_result_wr_data_ready,
    input ppk_wr_data_t                            result_axi_wr_data,
    input logic                                    axi_result_wr_resp_valid,
    input ppk_wr_resp_t                            axi_result_wr_resp,
    input logic                                    result_csr_cpl_error,
    input logic                                    result_csr_result_error,
    input logic          [AXI_ADDR_W-1:0]          result_csr_error_addr,
    input logic                                    malformed_in_ready,
    input logic                                    result_csr_idle,
    input logic          [   LANES-1:0]            lane_result_saved_valid,
    input logic          [   LANES-1:0][TAG_W-1:0] lane_result_saved_tag,
    input logic          [JOB_TAGS-1:0]            saved_q,
    input logic          [JOB_TAGS-1:0]            release_pending,
    input logic                                    build_valid_q,
    input logic                                    build_cpl,
    input logic                                    build_move,
    input logic                                    req_free,
    input logic                                    data_job_in_ready,
    input logic          [2*JOB_TAGS-1:0]          entry_valid_q,
    input logic          [2*JOB_TAGS-1:0]          entry_hit,
    input logic                                    resp_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_W = $clog2(JOB_TAGS + 2);
  localparam int unsigned SENT_DEPTH = 64;
  localparam int unsigned SENT_W = $clog2(SENT_DEPTH);

  logic [JOB_TAGS-1:0]             held_q;
  logic [JOB_TAGS-1:0]             malformed_q;
  logic [JOB_TAGS-1:0][      15:0] writes_q;
  logic [        15:0]             beats_owed_q;
  logic [         7:0][       7:0] burst_len_q;
  logic [         2:0]             burst_head_q;
  logic [         2:0]             burst_tail_q;
  logic [         7:0]             burst_beat_q;
  logic                            job_accept;
  logic                            req_accept;
  logic                            data_accept;
  logic [JOB_TAGS-1:0][WAIT_W-1:0] pending_wait_q;
  logic [AXI_ADDR_W-1:0]           sent_addr_q   [JOB_TAGS][SENT_DEPTH];
  logic [JOB_TAGS-1:0][SENT_W-1:0] sent_head_q;
  logic [JOB_TAGS-1:0][SENT_W-1:0] sent_tail_q;
  logic [         1:0]             failed_q;
  logic [         1:0][AXI_ADDR_W-1:0] failed_addr_q;

  assign job_accept  = dispatch_result_job_valid && result_dispatch_job_ready;
  assign req_accept  = result_axi_wr_req_valid && axi_result_wr_req_ready;
  assign data_accept = result_axi_wr_data_valid && axi_result_wr_data_ready;

  // Follow tags from dispatch to release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      malformed_q <= '0;
    end else begin
      if (result_dispatch_release_valid) begin
        held_q[result_dispatch_release_tag] <= 1'b0;
      end
      if (job_accept) begin
        held_q[dispatch_all_job.tag] <= 1'b1;
        malformed_q[dispatch_all_job.tag] <= dispatch_all_job.malformed;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !held_q[dispatch_all_job.tag])
  else $error("tag %0d dispatched while held", dispatch_all_job.tag);

  assert property (@(posedge clk) disable iff (!rst_n)
    result_dispatch_release_valid |-> held_q[result_dispatch_release_tag])
  else $error("tag %0d released twice or never dispatched", result_dispatch_release_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
    result_rsm_ref_dec.valid |->
    (result_dispatch_release_valid && !malformed_q[result_dispatch_release_tag]))
  else $error("slot reference released without a scanned job's record");

  assert property (@(posedge clk) disable iff (!rst_n)
    (result_dispatch_release_valid && !malformed_q[result_dispatch_release_tag]) |->
    result_rsm_ref_dec.valid)
  else $error("scanned job released without its slot reference");

  // A save is reported once, for a scanned job that is held
  for (genvar lane = 0; lane < LANES; lane++) begin : g_saved
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_result_saved_valid[lane] |->
      held_q[lane_result_saved_tag[lane]] && !malformed_q[lane_result_saved_tag[lane]] &&
      !saved_q[lane_result_saved_tag[lane]])
    else
      $error(
          "lane %0d reported a save for tag %0d twice or for no scanned job",
          lane,
          lane_result_saved_tag[lane]
      );
  end

  // A tag whose record is issued and whose save is taken is released within JOB_TAGS cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wait_q <= '0;
    end else begin
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        if (release_pending[tag] && (pending_wait_q[tag] != '1)) begin
          pending_wait_q[tag] <= pending_wait_q[tag] + 1'b1;
        end else if (!release_pending[tag]) begin
          pending_wait_q[tag] <= '0;
        end
      end
    end
  end

  for (genvar tag = 0; tag < JOB_TAGS; tag++) begin : g_pending
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_wait_q[tag]) <= JOB_TAGS)
    else $error("tag %0d waited over %0d cycles for its release", tag, JOB_TAGS);
  end

  assert property (@(posedge clk) disable iff (!rst_n) result_csr_idle |-> (held_q == '0))
  else $error("idle while a job is held");

  assert property (@(posedge clk) disable iff (!rst_n)
    job_accept && dispatch_all_job.malformed |-> malformed_in_ready)
  else $error("malformed queue refused a job");

  // Requests stay within the 256-byte block, data follows its request
  assert property (@(posedge clk) disable iff (!rst_n)
    result_axi_wr_req_valid |->
    ((32'(result_axi_wr_req.addr[7:5]) + 32'(result_axi_wr_req.len)) < 32'd8) &&
    (result_axi_wr_req.addr[4:0] == '0))
  else $error("result write crosses a 256-byte boundary");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_owed_q <= '0;
      writes_q <= '0;
    end else begin
      beats_owed_q <= beats_owed_q + (req_accept ? 16'(result_axi_wr_req.len) + 16'd1 : 16'd0) -
                      16'(data_accept);
      for (int tag = 0; tag < JOB_TAGS; tag++) begin
        writes_q[tag] <= writes_q[tag] +
                         16'(req_accept && (result_axi_wr_req.tag == CLIENT_TAG_W'(tag))) -
                         16'(axi_result_wr_resp_valid &&
                             (axi_result_wr_resp.tag == CLIENT_TAG_W'(tag)));
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    result_axi_wr_data_valid |-> (beats_owed_q != '0))
  else $error("write data ahead of its request");

  // Follow each burst's length to its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_len_q  <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      burst_beat_q <= '0;
    end else begin
      if (req_accept) begin
        burst_len_q[burst_tail_q] <= result_axi_wr_req.len;
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (data_accept) begin
        if (burst_beat_q == burst_len_q[burst_head_q]) begin
          burst_beat_q <= '0;
          burst_head_q <= burst_head_q + 1'b1;
        end else begin
          burst_beat_q <= burst_beat_q + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    result_axi_wr_data_valid |->
    (result_axi_wr_data.last == (burst_beat_q == burst_len_q[burst_head_q])))
  else $error("write burst length does not match its request");

  assert property (@(posedge clk) disable iff (!rst_n)
    axi_result_wr_resp_valid |-> (writes_q[axi_result_wr_resp.tag[TAG_W-1:0]] != '0))
  else $error("write response with nothing outstanding on its tag");

  // A record never waits for an address entry, and a burst always finds one
  assert property (@(posedge clk) disable iff (!rst_n)
    build_valid_q && build_cpl && req_free && data_job_in_ready |-> build_move)
  else $error("completion record held at the build stage");

  assert property (@(posedge clk) disable iff (!rst_n)
    build_move && !build_cpl |-> (entry_valid_q != '1))
  else $error("result burst built with the address table full");

  assert property (@(posedge clk) disable iff (!rst_n) resp_result |-> $onehot(entry_hit))
  else $error("result write response matched %0d address entries", $countones(entry_hit));

  // Keep each tag's write addresses in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_head_q <= '0;
      sent_tail_q <= '0;
      failed_q <= '0;
    end else begin
      if (req_accept) begin
        sent_tail_q[result_axi_wr_req.tag[TAG_W-1:0]] <=
            sent_tail_q[result_axi_wr_req.tag[TAG_W-1:0]] + 1'b1;
      end
      if (axi_result_wr_resp_valid) begin
        sent_head_q[axi_result_wr_resp.tag[TAG_W-1:0]] <=
            sent_head_q[axi_result_wr_resp.tag[TAG_W-1:0]] + 1'b1;
      end
      failed_q <= {failed_q[0], axi_result_wr_resp_valid && (axi_result_wr_resp.resp != AXI_RESP_OKAY)};
    end
  end

  always_ff @(posedge clk) begin
    if (req_accept) begin
      sent_addr_q[result_axi_wr_req.tag[TAG_W-1:0]][sent_tail_q[result_axi_wr_req.tag[TAG_W-1:0]]] <=
          result_axi_wr_req.addr;
    end
    failed_addr_q[0] <= sent_addr_q[axi_result_wr_resp.tag[TAG_W-1:0]]
                                   [sent_head_q[axi_result_wr_resp.tag[TAG_W-1:0]]];
    failed_addr_q[1] <= failed_addr_q[0];
  end

  for (genvar tag = 0; tag < JOB_TAGS; tag++) begin : g_sent
    assert property (@(posedge clk) disable iff (!rst_n) writes_q[tag] <= 16'(SENT_DEPTH))
    else $error("tag %0d has over %0d writes outstanding", tag, SENT_DEPTH);
  end

  // An error response reports the address of its own write two cycles later
  assert property (@(posedge clk) disable iff (!rst_n)
    failed_q[1] |-> (result_csr_cpl_error || result_csr_result_error) &&
                    (result_csr_error_addr == failed_addr_q[1]))
  else $error("error address 0x%016h, the failed write was at 0x%016h", $sampled(result_csr_error_addr),
              $sampled(failed_addr_q[1]));

  assert property (@(posedge clk) disable iff (!rst_n)
    (result_csr_cpl_error || result_csr_result_error) |-> failed_q[1])
  else $error("write error reported without an error response");

endmodule
