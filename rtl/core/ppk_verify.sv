// Shared literal verifier

module ppk_verify
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Store image writes
    input  logic                         rsm_verify_store_wr_valid,
    output logic                         verify_rsm_store_wr_ready,
    input  ppk_store_wr_t                rsm_verify_store_wr,
    input  ppk_slot_layout_t [SLOTS-1:0] rsm_verify_layout,

    // Lane items and history
    input  logic           [LANES-1:0]                   lane_verify_cand_valid,
    output logic           [LANES-1:0]                   verify_lane_cand_ready,
    input  ppk_cand_t      [LANES-1:0]                   lane_verify_cand,
    input  ppk_watermark_t [LANES-1:0]                   lane_verify_watermark,
    output logic           [LANES-1:0]                   verify_lane_hist_valid,
    output logic           [LANES-1:0][       POS_W-1:0] verify_lane_hist_pos,
    input  logic           [LANES-1:0][TAIL_BYTES*8-1:0] lane_verify_hist_data,
    input  logic           [LANES-1:0][TAIL_BYTES*8-1:0] lane_verify_hist_folded,
    input  logic           [LANES-1:0][   LIT_LEN_W-1:0] lane_verify_hist_len,
    output logic           [LANES-1:0]                   verify_lane_hold_valid,
    output logic           [LANES-1:0][       POS_W-1:0] verify_lane_hold_pos,

    // Tracker events
    output logic           [LANES-1:0][EVENTS_PER_CYCLE-1:0] verify_track_event_valid,
    input  logic           [LANES-1:0]                       track_verify_event_ready,
    output ppk_event_t     [LANES-1:0][EVENTS_PER_CYCLE-1:0] verify_track_event,
    output ppk_watermark_t [LANES-1:0]                       verify_track_watermark,
    output logic           [LANES-1:0]                       verify_lane_event_wait,

    // Status
    output logic [LANES-1:0]      verify_csr_candidate,
    output logic [LANES-1:0]      verify_csr_confirm,
    output logic [LANES-1:0][2:0] verify_csr_events,
    output logic                  verify_csr_idle
);

  localparam int unsigned INDEX_PORTS = INDEX_REQS;
  localparam int unsigned WORD_PORTS = ITEM_WORDS;
  localparam int unsigned LANE_LIT_PORTS = WORD_PORTS + INDEX_PORTS;
  localparam int unsigned LANE_RULE_PORTS = FANOUT_WORDS;
  localparam int unsigned LIT_PORTS = LANES * LANE_LIT_PORTS;
  localparam int unsigned RULE_PORTS = LANES * LANE_RULE_PORTS;

  logic [      LANES-1:0][ LANE_LIT_PORTS-1:0]                  lane_lit_req_valid;
  logic [      LANES-1:0][ LANE_LIT_PORTS-1:0][ LIT_ADDR_W-1:0] lane_lit_req_addr;
  logic [      LANES-1:0][ LANE_LIT_PORTS-1:0][STORE_BANKS-1:0] lane_lit_req_bank;
  logic [      LANES-1:0][ LANE_LIT_PORTS-1:0]                  lane_lit_req_grant;
  logic [      LANES-1:0][ LANE_LIT_PORTS-1:0][     WORD_W-1:0] lane_lit_resp_data;
  logic [      LANES-1:0][LANE_RULE_PORTS-1:0]                  lane_rule_req_valid;
  logic [      LANES-1:0][LANE_RULE_PORTS-1:0][RULE_ADDR_W-1:0] lane_rule_req_addr;
  logic [      LANES-1:0][LANE_RULE_PORTS-1:0][STORE_BANKS-1:0] lane_rule_req_bank;
  logic [      LANES-1:0][LANE_RULE_PORTS-1:0]                  lane_rule_req_grant;
  logic [      LANES-1:0][LANE_RULE_PORTS-1:0][     WORD_W-1:0] lane_rule_resp_data;
  logic [      LANES-1:0]                                       lane_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  // Bank activity is read by the bound checker only
  logic [STORE_BANKS-1:0][          LANES-1:0]                  lit_bank_grant;
  logic [STORE_BANKS-1:0]                                       lit_bank_write;
  logic [STORE_BANKS-1:0][          LANES-1:0]                  rule_bank_grant;
  logic [STORE_BANKS-1:0]                                       rule_bank_write;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ppk_verify_lane #(
        .INDEX_PORTS (INDEX_PORTS),
        .WORD_PORTS  (WORD_PORTS),
        .FANOUT_PORTS(LANE_RULE_PORTS)
    ) u_lane (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .rsm_verify_layout       (rsm_verify_layout),
        .lane_verify_cand_valid  (lane_verify_cand_valid[lane]),
        .verify_lane_cand_ready  (verify_lane_cand_ready[lane]),
        .lane_verify_cand        (lane_verify_cand[lane]),
        .lane_verify_watermark   (lane_verify_watermark[lane]),
        .verify_lane_hist_valid  (verify_lane_hist_valid[lane]),
        .verify_lane_hist_pos    (verify_lane_hist_pos[lane]),
        .lane_verify_hist_data   (lane_verify_hist_data[lane]),
        .lane_verify_hist_folded (lane_verify_hist_folded[lane]),
        .lane_verify_hist_len    (lane_verify_hist_len[lane]),
        .verify_lane_hold_valid  (verify_lane_hold_valid[lane]),
        .verify_lane_hold_pos    (verify_lane_hold_pos[lane]),
        .lit_req_valid           (lane_lit_req_valid[lane]),
        .lit_req_addr            (lane_lit_req_addr[lane]),
        .lit_req_bank            (lane_lit_req_bank[lane]),
        .lit_req_grant           (lane_lit_req_grant[lane]),
        .lit_resp_data           (lane_lit_resp_data[lane]),
        .rule_req_valid          (lane_rule_req_valid[lane]),
        .rule_req_addr           (lane_rule_req_addr[lane]),
        .rule_req_bank           (lane_rule_req_bank[lane]),
        .rule_req_grant          (lane_rule_req_grant[lane]),
        .rule_resp_data          (lane_rule_resp_data[lane]),
        .verify_track_event_valid(verify_track_event_valid[lane]),
        .track_verify_event_ready(track_verify_event_ready[lane]),
        .verify_track_event      (verify_track_event[lane]),
        .verify_track_watermark  (verify_track_watermark[lane]),
        .verify_lane_event_wait  (verify_lane_event_wait[lane]),
        .verify_csr_candidate    (verify_csr_candidate[lane]),
        .verify_csr_confirm      (verify_csr_confirm[lane]),
        .verify_csr_events       (verify_csr_events[lane]),
        .verify_lane_idle        (lane_idle[lane])
    );
  end

  ppk_lit_store #(
      .LIT_PORTS (LIT_PORTS),
      .RULE_PORTS(RULE_PORTS)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .store_wr_valid (rsm_verify_store_wr_valid),
      .store_wr_ready (verify_rsm_store_wr_ready),
      .store_wr       (rsm_verify_store_wr),
      .lit_req_valid  (lane_lit_req_valid),
      .lit_req_addr   (lane_lit_req_addr),
      .lit_req_bank   (lane_lit_req_bank),
      .lit_req_grant  (lane_lit_req_grant),
      .lit_resp_data  (lane_lit_resp_data),
      .rule_req_valid (lane_rule_req_valid),
      .rule_req_addr  (lane_rule_req_addr),
      .rule_req_bank  (lane_rule_req_bank),
      .rule_req_grant (lane_rule_req_grant),
      .rule_resp_data (lane_rule_resp_data),
      .lit_bank_grant (lit_bank_grant),
      .lit_bank_write (lit_bank_write),
      .rule_bank_grant(rule_bank_grant),
      .rule_bank_write(rule_bank_write)
  );

  assign verify_csr_idle = &lane_idle;

endmodule
