// Register block checker

module ppk_csr_check
  import ppk_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_axil_awready,
    input logic                              s_axil_wready,
    input logic                              s_axil_arready,
    input logic                              s_axil_bvalid,
    input logic                              s_axil_bready,
    input logic            [            1:0] s_axil_bresp,
    input logic                              s_axil_rvalid,
    input logic                              s_axil_rready,
    input logic            [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic            [      RINGS-1:0] csr_all_cring_clear,
    input ppk_slot_cmd_t                     csr_rsm_slot_cmd,
    input ppk_ctx_cmd_t                      csr_ctx_cmd,
    input ppk_lane_state_e [      LANES-1:0] lane_csr_state
);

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

endmodule
