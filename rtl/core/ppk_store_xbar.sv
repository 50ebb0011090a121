// Banked store with read crossbar

module ppk_store_xbar
  import ppk_pkg::WORD_W, ppk_pkg::RULE_ADDR_W, ppk_pkg::store_bank;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LANE_PORTS = 12,
    parameter int unsigned BANKS = 64,
    parameter int unsigned BANK_DEPTH = 64,
    parameter int unsigned ADDR_W = 12,
    localparam int unsigned PORTS = LANES * LANE_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Read ports, grouped by lane, data two cycles after the grant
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
    output logic [PORTS-1:0]            port_req_present,
    output logic [BANKS-1:0][LANES-1:0] bank_lane_grant,
    output logic [BANKS-1:0][LANES-1:0] bank_lane_winner,
    output logic [BANKS-1:0]            bank_write
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = ADDR_W - BANK_W;
  localparam int unsigned POINTER_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned WRITE_WAIT = 16;
  localparam int unsigned WAIT_W = $clog2(WRITE_WAIT);

  logic [ PORTS-1:0][BANK_W-1:0] port_bank;
  logic [ PORTS-1:0][ ROW_W-1:0] port_row;
  logic [ PORTS-1:0]             port_hold_q;
  logic [ PORTS-1:0]             port_lane_grant;
  logic [ LANES-1:0][ BANKS-1:0] lane_bank_grant;
  logic [BANK_W-1:0]             write_bank;
  logic [ ROW_W-1:0]             write_row;
  logic [ BANKS-1:0]             bank_busy;
  logic [ BANKS-1:0][WORD_W-1:0] bank_read_data;
  logic [ PORTS-1:0]             grant_q;
  logic [ PORTS-1:0][BANK_W-1:0] grant_bank_q;
  logic [WAIT_W-1:0]             write_wait_q;
  logic                          write_force;
  logic                          write_force_next;
  logic [ BANKS-1:0]             write_held_q;

  // Split every address into bank and row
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

  // Pick the port each lane presents at its bank
  // A port that was presented and not granted stays presented, so that a later request of
  // a lower port cannot take its turn back. Without one, the lowest requesting port is
  // picked. The compares use the ports' own flops, not the bank decode.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [LANE_PORTS-1:0]             valid;
    logic [LANE_PORTS-1:0]             hold;
    logic [LANE_PORTS-1:0][BANK_W-1:0] bank;
    logic [LANE_PORTS-1:0]             present;

    assign valid = port_req_valid[lane*LANE_PORTS+:LANE_PORTS];
    assign hold  = port_hold_q[lane*LANE_PORTS+:LANE_PORTS];
    assign bank  = port_bank[lane*LANE_PORTS+:LANE_PORTS];

    always_comb begin
      logic same;
      logic held_lower;
      logic held_other;
      logic valid_lower;
      for (int port = 0; port < LANE_PORTS; port++) begin
        held_lower  = 1'b0;
        held_other  = 1'b0;
        valid_lower = 1'b0;
        for (int other = 0; other < LANE_PORTS; other++) begin
          same = valid[other] && (bank[other] == bank[port]);
          if (other != port) begin
            held_other |= same && hold[other];
          end
          if (other < port) begin
            held_lower |= same && hold[other];
            valid_lower |= same;
          end
        end
        present[port] = valid[port] && (hold[port] ? !held_lower : !held_other && !valid_lower);
      end
    end

    assign port_req_present[lane*LANE_PORTS+:LANE_PORTS] = present;
  end

  // Keep a presented port presented until its grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_hold_q <= '0;
    end else begin
      port_hold_q <= port_req_present & ~port_req_grant;
    end
  end

  // Give a load write its bank once it has waited WRITE_WAIT cycles
  // A bank that a lane requests every cycle would otherwise hold the load off as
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

  // Decode the forced write's bank a cycle ahead
  // A waiting write keeps its address, so the bank it will hold is known in the cycle
  // before, and the write address stays off the path from the bank requests to the grants.
  assign write_force_next = write_valid && !write_ready && (write_wait_q == WAIT_W'(WRITE_WAIT - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_held_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        write_held_q[bank] <= write_force_next && (write_bank == BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [    PORTS-1:0]            port_here;
    logic [    LANES-1:0]            request;
    logic [    LANES-1:0][ROW_W-1:0] lane_row;
    logic [    LANES-1:0][LANES-1:0] same_row;
    logic [    LANES-1:0]            winner;
    logic [POINTER_W-1:0]            winner_lane;
    logic [POINTER_W-1:0]            pointer_q;
    logic [    ROW_W-1:0]            winner_row;
    logic                            held;
    logic                            write_here;
    logic                            enable;
    logic [    ROW_W-1:0]            row;

    assign held = write_held_q[bank];

    // Form each lane's request and presented row
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign port_here[port] = port_req_bank[port][bank];
    end

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [LANE_PORTS-1:0] present_here;

      assign present_here = port_req_present[lane*LANE_PORTS+:LANE_PORTS] &
          port_here[lane*LANE_PORTS+:LANE_PORTS];
      assign request[lane] = !held &&
          ((port_req_valid[lane*LANE_PORTS+:LANE_PORTS] & port_here[lane*LANE_PORTS+:LANE_PORTS]) != '0);

      always_comb begin
        lane_row[lane] = '0;
        for (int index = 0; index < LANE_PORTS; index++) begin
          if (present_here[index]) begin
            lane_row[lane] |= port_row[lane*LANE_PORTS+index];
          end
        end
      end

      // Compare the lane rows beside the arbiter
      for (genvar other = 0; other < LANES; other++) begin : g_other
        assign same_row[lane][other] = (lane_row[lane] == lane_row[other]);
      end

      assign lane_bank_grant[lane][bank] = bank_lane_grant[bank][lane];
    end

    // Take the first requesting lane at or past the pointer, else the first one
    always_comb begin
      logic [LANES-1:0] upper;
      logic [LANES-1:0] pick;
      for (int lane = 0; lane < LANES; lane++) begin
        upper[lane] = request[lane] && (lane >= int'(pointer_q));
      end
      pick = (upper != '0) ? upper : request;
      winner = pick & (~pick + 1'b1);
      winner_lane = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (winner[lane]) begin
          winner_lane = POINTER_W'(lane);
        end
      end
    end

    // Move the pointer past the winner
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer_q <= '0;
      end else if (bank_busy[bank]) begin
        pointer_q <= (int'(winner_lane) == LANES - 1) ? '0 : winner_lane + 1'b1;
      end
    end

    // Serve every lane that presents the winner's row
    always_comb begin
      winner_row = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (winner[lane]) begin
          winner_row |= lane_row[lane];
        end
        bank_lane_grant[bank][lane] = request[lane] && ((winner & same_row[lane]) != '0);
      end
    end

    assign bank_lane_winner[bank] = winner;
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

  // Pop the presented port of each granted lane
  for (genvar port = 0; port < PORTS; port++) begin : g_pop
    assign port_lane_grant[port] = (port_req_bank[port] & lane_bank_grant[port/LANE_PORTS]) != '0;
  end

  assign port_req_grant = port_req_present & port_lane_grant;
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
