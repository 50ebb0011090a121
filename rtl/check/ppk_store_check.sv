// Store crossbar checker

module ppk_store_check
  import ppk_pkg::*;
#(
    parameter int unsigned PORTS  = 4,
    parameter int unsigned BANKS  = 64,
    parameter int unsigned ADDR_W = 12
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [PORTS-1:0]             port_req_valid,
    input logic [PORTS-1:0][ADDR_W-1:0] port_req_addr,
    input logic [PORTS-1:0][ BANKS-1:0] port_req_bank,
    input logic [PORTS-1:0]             port_req_grant,
    input logic                         write_valid,
    input logic                         write_ready,
    input logic [BANKS-1:0][ PORTS-1:0] bank_port_grant,
    input logic [BANKS-1:0]             bank_write
);

  localparam int unsigned BANK_W = $clog2(BANKS);

  // Grant only what is asked
  assert property (@(posedge clk) disable iff (!rst_n) ((port_req_grant & ~port_req_valid) == '0))
  else $error("grant without request");

  // The bank a port brings is the fold of its address
  for (genvar port = 0; port < PORTS; port++) begin : g_bank_of
    assert property (@(posedge clk) disable iff (!rst_n) port_req_valid[port] |->
        (port_req_bank[port] == (BANKS'(1) << store_bank(RULE_ADDR_W'(port_req_addr[port])))))
    else $error("port bank differs from its address");
  end

  // Take the write only when its bank is free
  assert property (@(posedge clk) disable iff (!rst_n) (write_valid && write_ready) |-> ($countones(
      bank_write
  ) == 1))
  else $error("write lost");

  assert property (@(posedge clk) disable iff (!rst_n) ($countones(bank_write) <= 1))
  else $error("write on two banks");

  // Take a waiting write within 16 cycles, however busy its bank
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> ##[0:16] write_ready)
  else $error("write waited more than 16 cycles");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Serve one row per bank and cycle
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      for (genvar other = port + 1; other < PORTS; other++) begin : g_other
        assert property (@(posedge clk) disable iff (!rst_n)
          (bank_port_grant[bank][port] && bank_port_grant[bank][other]) |->
              (port_req_addr[port][ADDR_W-1:BANK_W] == port_req_addr[other][ADDR_W-1:BANK_W]))
        else $error("bank served two rows");
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      bank_write[bank] |-> (bank_port_grant[bank] == '0))
    else $error("bank read and written together");
  end

endmodule
