// Store crossbar checker

module ppk_store_check
  import ppk_pkg::WORD_W, ppk_pkg::RULE_ADDR_W, ppk_pkg::store_bank;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LANE_PORTS = 12,
    parameter int unsigned BANKS = 64,
    parameter int unsigned ADDR_W = 12,
    localparam int unsigned PORTS = LANES * LANE_PORTS
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [PORTS-1:0]             port_req_valid,
    input logic [PORTS-1:0][ADDR_W-1:0] port_req_addr,
    input logic [PORTS-1:0][ BANKS-1:0] port_req_bank,
    input logic [PORTS-1:0]             port_req_grant,
    input logic [PORTS-1:0]             port_req_present,
    input logic                         write_valid,
    input logic                         write_ready,
    input logic [BANKS-1:0][ LANES-1:0] bank_lane_grant,
    input logic [BANKS-1:0][ LANES-1:0] bank_lane_winner,
    input logic [BANKS-1:0]             bank_write
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = ADDR_W - BANK_W;
  localparam int unsigned WAIT_W = 3;

  // Turn of one lane at a bank, and one more when a forced write takes the bank
  localparam int unsigned TURN = LANES;
  localparam int unsigned TURN_WRITE = LANES + 1;

  logic [BANKS-1:0][LANES-1:0]               lane_request;
  logic [BANKS-1:0][LANES-1:0][LANE_PORTS:0] lane_presented;
  logic [BANKS-1:0][LANES-1:0][   ROW_W-1:0] lane_row;
  logic [BANKS-1:0][LANES-1:0][LANE_PORTS:0] lane_popped;
  logic [BANKS-1:0][ROW_W-1:0]               winner_row;
  logic [BANKS-1:0]                          bank_forced;
  logic [PORTS-1:0]                          port_forced;
  logic [PORTS-1:0]                          port_waiting_q;

  // Rebuild each lane's request, presented row and pops from the port signals
  always_comb begin
    int unsigned port;
    for (int bank = 0; bank < BANKS; bank++) begin
      winner_row[bank] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_request[bank][lane] = 1'b0;
        lane_presented[bank][lane] = '0;
        lane_row[bank][lane] = '0;
        lane_popped[bank][lane] = '0;
        for (int index = 0; index < LANE_PORTS; index++) begin
          port = lane * LANE_PORTS + index;
          if (port_req_valid[port] && port_req_bank[port][bank]) begin
            lane_request[bank][lane] = 1'b1;
          end
          if (port_req_present[port] && port_req_bank[port][bank]) begin
            lane_presented[bank][lane] = lane_presented[bank][lane] + 1'b1;
            lane_row[bank][lane] = port_req_addr[port][ADDR_W-1:BANK_W];
          end
          if (port_req_grant[port] && port_req_bank[port][bank]) begin
            lane_popped[bank][lane] = lane_popped[bank][lane] + 1'b1;
          end
        end
        if (bank_lane_winner[bank][lane]) begin
          winner_row[bank] = lane_row[bank][lane];
        end
      end
    end
  end

  // Mark a write that takes a bank from its requests
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_forced[bank] = bank_write[bank] && (lane_request[bank] != '0);
    end
    for (int port = 0; port < PORTS; port++) begin
      port_forced[port] = bank_forced[port_req_addr[port][BANK_W-1:0]];
    end
  end

  // Grant only what is asked and presented
  assert property (@(posedge clk) disable iff (!rst_n) ((port_req_grant & ~port_req_valid) == '0))
  else $error("grant without request");

  assert property (@(posedge clk) disable iff (!rst_n) ((port_req_grant & ~port_req_present) == '0))
  else $error("grant of a port not presented");

  assert property (@(posedge clk) disable iff (!rst_n) ((port_req_present & ~port_req_valid) == '0))
  else $error("port presented without request");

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

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int unsigned FIRST = (port / LANE_PORTS) * LANE_PORTS;

    logic [WAIT_W-1:0] wait_q;
    logic              forced_q;
    logic              forced;
    logic              started_q;
    logic              started;
    logic              lower_valid;

    // The bank a port brings is the bank of its address
    assert property (@(posedge clk) disable iff (!rst_n) port_req_valid[port] |->
        (port_req_bank[port] == (BANKS'(1) << store_bank(
        RULE_ADDR_W'(port_req_addr[port])
    ))))
    else $error("port bank differs from its address");

    // Count the cycles since the port was first presented
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q    <= '0;
        forced_q  <= 1'b0;
        started_q <= 1'b0;
      end else if (port_req_grant[port] || !port_req_valid[port]) begin
        wait_q    <= '0;
        forced_q  <= 1'b0;
        started_q <= 1'b0;
      end else if (started) begin
        wait_q    <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
        forced_q  <= forced;
        started_q <= 1'b1;
      end
    end

    assign started = port_req_present[port] || started_q;
    assign forced  = forced_q || port_forced[port];

    // Serve a port within one turn of the lanes from its first presentation
    assert property (@(posedge clk) disable iff (!rst_n)
      (started && !forced && (wait_q == WAIT_W'(TURN - 1))) |-> port_req_grant[port])
    else $error("port waited past %0d cycles from its presentation", TURN);

    assert property (@(posedge clk) disable iff (!rst_n)
      (started && (wait_q >= WAIT_W'(TURN_WRITE - 1))) |-> port_req_grant[port])
    else
      $error("port waited past %0d cycles from its presentation with a forced write", TURN_WRITE);

    // Keep a presented row until it is granted
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_waiting_q[port] <= 1'b0;
      end else begin
        port_waiting_q[port] <= port_req_present[port] && !port_req_grant[port];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      (port_waiting_q[port] && port_req_valid[port]) |-> port_req_present[port])
    else $error("presented port replaced before its grant");

    // Present the lowest port when the lane picks a new row
    always_comb begin
      lower_valid = 1'b0;
      for (int other = FIRST; other < port; other++) begin
        if (port_req_valid[other] &&
            (port_req_addr[other][BANK_W-1:0] == port_req_addr[port][BANK_W-1:0])) begin
          lower_valid = 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      (port_req_present[port] && !port_waiting_q[port]) |-> !lower_valid)
    else $error("new row presented past a lower port");
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_write[bank] |-> (bank_lane_grant[bank] == '0))
    else $error("bank read and written together");

    // Grant the winner, work-conserving
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_lane_winner[bank]))
    else $error("bank has two winners");

    assert property (@(posedge clk) disable iff (!rst_n)
      ((bank_lane_winner[bank] & ~bank_lane_grant[bank]) == '0))
    else $error("bank winner not granted");

    assert property (@(posedge clk) disable iff (!rst_n)
      ((lane_request[bank] != '0) && !bank_forced[bank]) |-> (bank_lane_winner[bank] != '0))
    else $error("requested bank idle");

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [WAIT_W-1:0] wait_q;
      logic              forced_q;
      logic              forced;
      logic [ LANES-1:0] won_q;

      // Present one port per requesting lane, and pop exactly that one
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_presented[bank][lane] == (LANE_PORTS + 1)'(lane_request[bank][lane]))
      else $error("lane request without one presented port");

      assert property (@(posedge clk) disable iff (!rst_n)
        (lane_popped[bank][lane] == (LANE_PORTS + 1)'(bank_lane_grant[bank][lane])))
      else $error("lane grant popped %0d ports", lane_popped[bank][lane]);

      // Serve one row per bank and cycle
      assert property (@(posedge clk) disable iff (!rst_n)
        bank_lane_grant[bank][lane] |-> (lane_row[bank][lane] == winner_row[bank]))
      else $error("bank served two rows");

      // Count the cycles of a held request and the lanes that won meanwhile
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q   <= '0;
          forced_q <= 1'b0;
          won_q    <= '0;
        end else if (lane_request[bank][lane] && !bank_lane_grant[bank][lane]) begin
          wait_q   <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
          forced_q <= forced;
          won_q    <= won_q | bank_lane_winner[bank];
        end else begin
          wait_q   <= '0;
          forced_q <= 1'b0;
          won_q    <= '0;
        end
      end

      assign forced = forced_q || bank_forced[bank];

      // Serve a held request within one turn of the lanes
      assert property (@(posedge clk) disable iff (!rst_n)
        (lane_request[bank][lane] && !forced && (wait_q == WAIT_W'(TURN - 1))) |->
            bank_lane_grant[bank][lane])
      else $error("lane request waited past %0d cycles", TURN);

      assert property (@(posedge clk) disable iff (!rst_n)
        (lane_request[bank][lane] && (wait_q >= WAIT_W'(TURN_WRITE - 1))) |->
            bank_lane_grant[bank][lane])
      else $error("lane request waited past %0d cycles with a forced write", TURN_WRITE);

      assert property (@(posedge clk) disable iff (!rst_n)
        lane_request[bank][lane] |-> ((won_q & bank_lane_winner[bank]) == '0))
      else $error("another lane won twice during a held request");
    end
  end

endmodule
