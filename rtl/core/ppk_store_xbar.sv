// Banked store with read crossbar

module ppk_store_xbar
  import ppk_pkg::*;
#(
    parameter int unsigned PORTS = 4,
    parameter int unsigned BANKS = 64,
    parameter int unsigned BANK_DEPTH = 64,
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Read ports, data two cycles after the grant
    input  logic [PORTS-1:0]             port_req_valid,
    input  logic [PORTS-1:0][ADDR_W-1:0] port_req_addr,
    input  logic [PORTS-1:0][ BANKS-1:0] port_req_bank,
    output logic [PORTS-1:0]             port_req_grant,
    output logic [PORTS-1:0][WORD_W-1:0] port_resp_data,

    // Writes on spare bank cycles
    input  logic              write_valid,
    output logic              write_ready,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [WORD_W-1:0] write_data,

    // Checker view
    output logic [BANKS-1:0][PORTS-1:0] bank_port_grant,
    output logic [BANKS-1:0]            bank_write
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = ADDR_W - BANK_W;
  localparam int unsigned WRITE_WAIT = 16;
  localparam int unsigned WAIT_W = $clog2(WRITE_WAIT);

  logic [ PORTS-1:0][BANK_W-1:0] port_bank;
  logic [ PORTS-1:0][ ROW_W-1:0] port_row;
  logic [BANK_W-1:0]             write_bank;
  logic [ ROW_W-1:0]             write_row;
  logic [ BANKS-1:0]             bank_busy;
  logic [ BANKS-1:0][WORD_W-1:0] bank_read_data;
  logic [ PORTS-1:0]             grant_q;
  logic [ PORTS-1:0][BANK_W-1:0] grant_bank_q;
  logic [ PORTS-1:0][ PORTS-1:0] same_row;
  logic [WAIT_W-1:0]             write_wait_q;
  logic                          write_force;

  // Spread words over banks by folding the address, a bijection per row
  // Each port also brings the one-hot bank, folded as its read was queued, so that the
  // request decode stays off the grant loop.
  always_comb begin
    logic [ADDR_W-1:0] addr;
    for (int port = 0; port < PORTS; port++) begin
      addr = port_req_addr[port];
      port_bank[port] = BANK_W'(store_bank(RULE_ADDR_W'(addr)));
      port_row[port] = addr[ADDR_W-1:BANK_W];
    end
    write_bank = BANK_W'(store_bank(RULE_ADDR_W'(write_addr)));
    write_row  = write_addr[ADDR_W-1:BANK_W];
  end

  // Compare the port rows beside the arbiters, so that a grant only ANDs the winner in
  always_comb begin
    logic [PORTS-1:0] match;
    for (int port = 0; port < PORTS; port++) begin
      for (int other = 0; other < PORTS; other++) begin
        match[other] = (port_row[port] == port_row[other]);
      end
      same_row[port] = match;
    end
  end

  // Give a load write its bank once it has waited WRITE_WAIT cycles
  // A bank that a port requests every cycle would otherwise hold the load off as
  // long as the traffic lasts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait_q <= '0;
    end else if (!write_valid || write_ready) begin
      write_wait_q <= '0;
    end else if (!write_force) begin
      write_wait_q <= write_wait_q + 1'b1;
    end
  end

  assign write_force = (write_wait_q == WAIT_W'(WRITE_WAIT - 1));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [PORTS-1:0] request;
    logic [PORTS-1:0] winner;
    logic [ROW_W-1:0] winner_row;
    logic             held;
    logic             write_here;
    logic             enable;
    logic [ROW_W-1:0] row;

    assign held = write_force && (write_bank == BANK_W'(bank));

    for (genvar port = 0; port < PORTS; port++) begin : g_request
      assign request[port] = port_req_valid[port] && port_req_bank[port][bank] && !held;
    end

    ppk_rr_arb #(
        .N(PORTS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request),
        .advance(|request),
        .grant  (winner)
    );

    // Serve every port that asks for the winner's row
    always_comb begin
      winner_row = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (winner[port]) begin
          winner_row = port_row[port];
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        bank_port_grant[bank][port] = request[port] && ((winner & same_row[port]) != '0);
      end
    end

    assign bank_busy[bank] = |request;
    assign write_here = write_valid && !bank_busy[bank] && (write_bank == BANK_W'(bank));
    assign enable = bank_busy[bank] || write_here;
    assign row = bank_busy[bank] ? winner_row : write_row;
    assign bank_write[bank] = write_here;

    ppk_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk       (clk),
        .enable    (enable),
        .write     (write_here),
        .addr      (row),
        .write_data(write_data),
        .read_data (bank_read_data[bank])
    );
  end

  always_comb begin
    port_req_grant = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      port_req_grant |= bank_port_grant[bank];
    end
  end

  assign write_ready = !bank_busy[write_bank];

  // Remember which bank answers each port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      grant_q <= port_req_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (port_req_grant[port]) begin
        grant_bank_q[port] <= port_bank[port];
      end
    end
  end

  // Return read data, held until the next read of the port
  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (grant_q[port]) begin
        port_resp_data[port] <= bank_read_data[grant_bank_q[port]];
      end
    end
  end

endmodule
