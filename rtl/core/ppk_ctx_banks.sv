// Context cache data banks

module ppk_ctx_banks
  import ppk_pkg::*;
#(
    parameter  int unsigned PORTS  = 10,
    parameter  int unsigned BANKS  = 8,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [PORTS-1:0]             port_valid,
    input  logic [PORTS-1:0]             port_write,
    input  logic [PORTS-1:0][BANK_W-1:0] port_bank,
    input  logic [PORTS-1:0][ADDR_W-1:0] port_addr,
    input  logic [PORTS-1:0][WORD_W-1:0] port_data,
    output logic [PORTS-1:0]             port_grant,
    output logic [BANKS-1:0][WORD_W-1:0] bank_read_data
);

  localparam int unsigned SHARED = PORTS - 1;

  logic [BANKS-1:0][PORTS-1:0] bank_grant;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [ PORTS-1:0] request;
    logic [SHARED-1:0] shared_grant;
    logic              ram_enable;
    logic              ram_write;
    logic [ADDR_W-1:0] ram_addr;
    logic [WORD_W-1:0] ram_write_data;

    always_comb begin
      for (int port = 0; port < PORTS; port++) begin
        request[port] = port_valid[port] && (port_bank[port] == BANK_W'(bank));
      end
    end

    // Give port 0 the bank outright, share the rest round-robin
    ppk_rr_arb #(
        .N(SHARED)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request[PORTS-1:1]),
        .advance(!request[0]),
        .grant  (shared_grant)
    );

    assign bank_grant[bank] = request[0] ? PORTS'(1) : {shared_grant & {SHARED{!request[0]}}, 1'b0};

    // Steer the winner onto the RAM
    always_comb begin
      ram_enable = (request != '0);
      ram_write = 1'b0;
      ram_addr = '0;
      ram_write_data = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (bank_grant[bank][port]) begin
          ram_write = ram_write | port_write[port];
          ram_addr = ram_addr | port_addr[port];
          ram_write_data = ram_write_data | port_data[port];
        end
      end
    end

    ppk_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk       (clk),
        .enable    (ram_enable),
        .write     (ram_write),
        .addr      (ram_addr),
        .write_data(ram_write_data),
        .read_data (bank_read_data[bank])
    );
  end

  always_comb begin
    port_grant = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      port_grant = port_grant | bank_grant[bank];
    end
  end

endmodule
