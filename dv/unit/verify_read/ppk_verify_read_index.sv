// Index read step for synthesis alone

module ppk_verify_read_index
  import ppk_pkg::*;
#(
    parameter int unsigned PORTS = 8,
    parameter int unsigned REQS = 8,
    parameter int unsigned META_W = 64,
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                                   in_valid,
    output logic                                   in_ready,
    input  logic [META_W-1:0]                      in_meta,
    input  logic [  REQS-1:0]                      in_req_valid,
    input  logic [  REQS-1:0][     LIT_ADDR_W-1:0] in_req_addr,
    input  logic [  REQS-1:0][    STORE_BANKS-1:0] in_req_bank,

    output logic [PORTS-1:0]                       port_req_valid,
    output logic [PORTS-1:0][      LIT_ADDR_W-1:0] port_req_addr,
    output logic [PORTS-1:0][     STORE_BANKS-1:0] port_req_bank,
    input  logic [PORTS-1:0]                       port_req_grant,
    input  logic [PORTS-1:0][          WORD_W-1:0] port_resp_data,

    output logic                                   out_valid,
    input  logic                                   out_ready,
    output logic [META_W-1:0]                      out_meta,
    output logic [  REQS-1:0][          WORD_W-1:0] out_data,

    output logic idle
);

  ppk_verify_read #(
      .PORTS  (PORTS),
      .REQS   (REQS),
      .META_W (META_W),
      .ADDR_W (LIT_ADDR_W),
      .ENTRIES(ENTRIES)
  ) u_index (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_meta       (in_meta),
      .in_req_valid  (in_req_valid),
      .in_req_addr   (in_req_addr),
      .in_req_bank   (in_req_bank),
      .port_req_valid(port_req_valid),
      .port_req_addr (port_req_addr),
      .port_req_bank (port_req_bank),
      .port_req_grant(port_req_grant),
      .port_resp_data(port_resp_data),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_meta      (out_meta),
      .out_data      (out_data),
      .idle          (idle)
  );

endmodule
