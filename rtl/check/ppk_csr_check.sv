// Register block checker

module ppk_csr_check
  import ppk_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       s_axil_awready,
    input logic                                                       s_axil_wready,
    input logic                                                       s_axil_arready,
    input logic                                                       s_axil_bvalid,
    input logic                                                       s_axil_bready,
    input logic            [              1:0]                        s_axil_bresp,
    input logic                                                       s_axil_rvalid,
    input logic                                                       s_axil_rready,
    input logic            [  AXIL_DATA_W-1:0]                        s_axil_rdata,
    input logic            [        RINGS-1:0]                        csr_all_cring_clear,
    input ppk_slot_cmd_t                                              csr_rsm_slot_cmd,
    input ppk_ctx_cmd_t                                               csr_ctx_cmd,
    input ppk_lane_state_e [        LANES-1:0]                        lane_csr_state,
    input logic            [PERF_COUNTERS-1:0][           31:0]       perf_q,
    input logic            [        LANES-1:0][LANE_STATES-1:0][31:0] lane_perf_q,
    input logic                                                       write_global,
    input logic                                                       write_lane_perf,
    input logic            [              7:0]                        write_global_offset,
    input logic            [  AXIL_ADDR_W-1:0]                        aw_addr_q
);

  logic [LANES-1:0] sum_broken_q;

  // Only the valid bits of the commands are checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{csr_rsm_slot_cmd, csr_ctx_cmd};
  /* verilator lint_on UNUSEDSIGNAL */

  ppk_handshake_check #(
      .WIDTH(2)
  ) u_b_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data (s_axil_bresp)
  );

  ppk_handshake_check #(
      .WIDTH(AXIL_DATA_W)
  ) u_r_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data (s_axil_rdata)
  );

  // Nothing is accepted or offered in reset
  assert property (@(posedge clk)
    !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
                 s_axil_rvalid))
  else $error("register port active in reset");

  // Command pulses last one cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_rsm_slot_cmd.valid |=> !csr_rsm_slot_cmd.valid)
  else $error("slot command longer than a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) csr_ctx_cmd.valid |=> !csr_ctx_cmd.valid)
  else $error("context command longer than a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
    (csr_all_cring_clear != '0) |=> (csr_all_cring_clear == '0))
  else $error("completion ring clear longer than a cycle");

  // Every lane is in one of the counted states
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_state
    assert property (@(posedge clk) disable iff (!rst_n) 32'(lane_csr_state[lane]) < LANE_STATES)
    else $error("lane %0d reports state %0d", lane, lane_csr_state[lane]);
  end

  // A lane's nine state counters add up to the cycle counter until one of them is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_broken_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ((write_global && (write_global_offset == REG_PERF_BASE[7:0])) ||
            (write_lane_perf && (aw_addr_q[7:6] == 2'(lane))) || (perf_q[PERF_CYCLES] == '1)) begin
          sum_broken_q[lane] <= 1'b1;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sum
    logic [35:0] sum;

    always_comb begin
      sum = '0;
      for (int state = 0; state < LANE_STATES; state++) begin
        sum = sum + 36'(lane_perf_q[lane][state]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      !sum_broken_q[lane] |-> (sum == 36'(perf_q[PERF_CYCLES])))
    else
      $error(
          "lane %0d state counters add up to %0d, not the %0d cycles counted",
          lane,
          sum,
          perf_q[PERF_CYCLES]
      );
  end

endmodule
