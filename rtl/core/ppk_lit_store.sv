// Literal and rule stores

module ppk_lit_store
  import ppk_pkg::*;
#(
    parameter int unsigned LIT_PORTS  = LANES * 12,
    parameter int unsigned RULE_PORTS = LANES * 6
) (
    input logic clk,
    input logic rst_n,

    // Image writes from the ruleset manager
    input  logic          store_wr_valid,
    output logic          store_wr_ready,
    input  ppk_store_wr_t store_wr,

    // Literal store reads
    input  logic [LIT_PORTS-1:0]                  lit_req_valid,
    input  logic [LIT_PORTS-1:0][ LIT_ADDR_W-1:0] lit_req_addr,
    input  logic [LIT_PORTS-1:0][STORE_BANKS-1:0] lit_req_bank,
    output logic [LIT_PORTS-1:0]                  lit_req_grant,
    output logic [LIT_PORTS-1:0][     WORD_W-1:0] lit_resp_data,

    // Rule store reads
    input  logic [RULE_PORTS-1:0]                  rule_req_valid,
    input  logic [RULE_PORTS-1:0][RULE_ADDR_W-1:0] rule_req_addr,
    input  logic [RULE_PORTS-1:0][STORE_BANKS-1:0] rule_req_bank,
    output logic [RULE_PORTS-1:0]                  rule_req_grant,
    output logic [RULE_PORTS-1:0][     WORD_W-1:0] rule_resp_data,

    // Checker view
    output logic [STORE_BANKS-1:0][LANES-1:0] lit_bank_grant,
    output logic [STORE_BANKS-1:0]            lit_bank_write,
    output logic [STORE_BANKS-1:0][LANES-1:0] rule_bank_grant,
    output logic [STORE_BANKS-1:0]            rule_bank_write
);

  localparam int unsigned LIT_BANK_DEPTH = LIT_STORE_WORDS / STORE_BANKS;
  localparam int unsigned RULE_BANK_DEPTH = RULE_STORE_WORDS / STORE_BANKS;
  localparam int unsigned LIT_LANE_PORTS = LIT_PORTS / LANES;
  localparam int unsigned RULE_LANE_PORTS = RULE_PORTS / LANES;

  logic                              lit_write_valid;
  logic                              lit_write_ready;
  logic                              rule_write_valid;
  logic                              rule_write_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // Presented ports and bank winners serve the crossbars' bound checkers
  logic [  LIT_PORTS-1:0]            lit_port_present;
  logic [STORE_BANKS-1:0][LANES-1:0] lit_bank_winner;
  logic [ RULE_PORTS-1:0]            rule_port_present;
  logic [STORE_BANKS-1:0][LANES-1:0] rule_bank_winner;
  /* verilator lint_on UNUSEDSIGNAL */

  // Steer the write to its store
  assign lit_write_valid  = store_wr_valid && (store_wr.store == STORE_LIT);
  assign rule_write_valid = store_wr_valid && (store_wr.store == STORE_RULE);
  assign store_wr_ready   = (store_wr.store == STORE_LIT) ? lit_write_ready : rule_write_ready;

  ppk_store_xbar #(
      .LANES     (LANES),
      .LANE_PORTS(LIT_LANE_PORTS),
      .BANKS     (STORE_BANKS),
      .BANK_DEPTH(LIT_BANK_DEPTH),
      .ADDR_W    (LIT_ADDR_W)
  ) u_lit (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_req_valid  (lit_req_valid),
      .port_req_addr   (lit_req_addr),
      .port_req_bank   (lit_req_bank),
      .port_req_grant  (lit_req_grant),
      .port_resp_data  (lit_resp_data),
      .write_valid     (lit_write_valid),
      .write_ready     (lit_write_ready),
      .write_addr      (store_wr.addr[LIT_ADDR_W-1:0]),
      .write_data      (store_wr.data),
      .port_req_present(lit_port_present),
      .bank_lane_grant (lit_bank_grant),
      .bank_lane_winner(lit_bank_winner),
      .bank_write      (lit_bank_write)
  );

  ppk_store_xbar #(
      .LANES     (LANES),
      .LANE_PORTS(RULE_LANE_PORTS),
      .BANKS     (STORE_BANKS),
      .BANK_DEPTH(RULE_BANK_DEPTH),
      .ADDR_W    (RULE_ADDR_W)
  ) u_rule (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_req_valid  (rule_req_valid),
      .port_req_addr   (rule_req_addr),
      .port_req_bank   (rule_req_bank),
      .port_req_grant  (rule_req_grant),
      .port_resp_data  (rule_resp_data),
      .write_valid     (rule_write_valid),
      .write_ready     (rule_write_ready),
      .write_addr      (store_wr.addr),
      .write_data      (store_wr.data),
      .port_req_present(rule_port_present),
      .bank_lane_grant (rule_bank_grant),
      .bank_lane_winner(rule_bank_winner),
      .bank_write      (rule_bank_write)
  );

endmodule
