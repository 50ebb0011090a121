// Read step bench with four lanes and a store model

module tb_verify_read_bench
  import ppk_pkg::*;
#(
    parameter NAME = "read",
    parameter int unsigned PORTS = 4,
    parameter int unsigned REQS = 4,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ADDR_W = 12,
    parameter bit FANOUT = 1'b0
) (
    input  logic        clk,
    input  logic        start,
    input  int unsigned seed,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned LANES = 4;
  localparam int unsigned META_W = 16;
  localparam int unsigned MAX_ITEMS = 512;
  localparam int unsigned ROWS = 1 << (ADDR_W - STORE_BANK_W);
  localparam int unsigned WARM = 16;
  localparam int unsigned STALL_LIMIT = 4000;

  // Case numbers
  localparam int unsigned CASE_AIMED = 0;
  localparam int unsigned CASE_THREE = 1;
  localparam int unsigned CASE_ALTERNATE = 2;
  localparam int unsigned CASE_FANOUT = 3;
  localparam int unsigned CASE_RANDOM = 4;
  localparam int unsigned CASE_ONE_BANK = 5;
  localparam int unsigned CASE_PAIRS = 6;
  localparam int unsigned CASE_RESET = 7;

  logic                                              rst_n;

  // Lane sides of the steps
  logic                                              in_valid         [LANES];
  logic                                              in_ready         [LANES];
  logic        [ META_W-1:0]                         in_meta          [LANES];
  logic        [   REQS-1:0]                         in_req_valid     [LANES];
  logic        [   REQS-1:0][     ADDR_W-1:0]        in_req_addr      [LANES];
  logic        [   REQS-1:0][STORE_BANKS-1:0]        in_req_bank      [LANES];
  logic                                              out_valid        [LANES];
  logic                                              out_ready        [LANES];
  logic        [ META_W-1:0]                         out_meta         [LANES];
  logic        [   REQS-1:0][     WORD_W-1:0]        out_data         [LANES];
  logic                                              idle             [LANES];

  // Store sides of the steps
  logic        [  PORTS-1:0]                         req_valid        [LANES];
  logic        [  PORTS-1:0][     ADDR_W-1:0]        req_addr         [LANES];
  logic        [  PORTS-1:0][STORE_BANKS-1:0]        req_bank         [LANES];
  logic        [  PORTS-1:0]                         req_grant        [LANES];
  logic        [  PORTS-1:0][     WORD_W-1:0]        resp_data        [LANES];
  logic        [  PORTS-1:0]                         read_valid_q     [LANES];
  logic        [  PORTS-1:0][     ADDR_W-1:0]        read_addr_q      [LANES];
  logic        [        1:0]                         pointer_q        [STORE_BANKS];
  logic        [        1:0]                         winner           [STORE_BANKS];
  logic        [STORE_BANKS-1:0]                     bank_taken;
  logic                                              asking           [STORE_BANKS] [LANES];
  int unsigned                                       asking_port      [STORE_BANKS] [LANES];
  int unsigned                                       bad_requests;
  int unsigned                                       lane_conflicts;

  // Items of the running case
  int unsigned                                       item_count;
  logic        [   REQS-1:0]                         item_valid       [LANES] [MAX_ITEMS];
  logic        [ ADDR_W-1:0]                         item_addr        [LANES] [MAX_ITEMS] [REQS];
  int unsigned                                       sent             [LANES];
  int unsigned                                       received         [LANES];
  int unsigned                                       pop_cycle        [LANES] [MAX_ITEMS];
  int unsigned                                       errors;
  int unsigned                                       cycle;
  int unsigned                                       ready_percent;
  logic                                              running;
  int unsigned                                       random_state;
  int unsigned                                       ready_state;
  logic                                              short_run;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ppk_verify_read #(
        .PORTS  (PORTS),
        .REQS   (REQS),
        .META_W (META_W),
        .ADDR_W (ADDR_W),
        .ENTRIES(ENTRIES)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_valid      (in_valid[lane]),
        .in_ready      (in_ready[lane]),
        .in_meta       (in_meta[lane]),
        .in_req_valid  (in_req_valid[lane]),
        .in_req_addr   (in_req_addr[lane]),
        .in_req_bank   (in_req_bank[lane]),
        .port_req_valid(req_valid[lane]),
        .port_req_addr (req_addr[lane]),
        .port_req_bank (req_bank[lane]),
        .port_req_grant(req_grant[lane]),
        .port_resp_data(resp_data[lane]),
        .out_valid     (out_valid[lane]),
        .out_ready     (out_ready[lane]),
        .out_meta      (out_meta[lane]),
        .out_data      (out_data[lane]),
        .idle          (idle[lane])
    );
  end

  // Give each store word its own value
  function automatic logic [WORD_W-1:0] word_of(input logic [ADDR_W-1:0] addr);
    logic [WORD_W-1:0] value;
    for (int chunk = 0; chunk < WORD_W / 32; chunk++) begin
      value[chunk*32+:32] = ((32'(addr) + 32'd1) * 32'h9E37_79B1) ^ (32'(chunk) * 32'h85EB_CA6B);
    end
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] addr_of(input int unsigned bank, input int unsigned row);
    return ADDR_W'((row % ROWS) * STORE_BANKS + (bank % STORE_BANKS));
  endfunction

  // Step a xorshift generator, so that every simulator draws the same values
  function automatic int unsigned next_random(input int unsigned state);
    int unsigned value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  task automatic draw(input int unsigned range, output int unsigned value);
    random_state = next_random(random_state);
    value = random_state % range;
  endtask

  // Present the next item of each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_valid[lane] = running && (sent[lane] < item_count);
      in_meta[lane] = META_W'(sent[lane]);
      in_req_valid[lane] = '0;
      in_req_addr[lane] = '0;
      in_req_bank[lane] = '0;
      if (sent[lane] < item_count) begin
        in_req_valid[lane] = item_valid[lane][sent[lane]];
        for (int req = 0; req < REQS; req++) begin
          in_req_addr[lane][req] = item_addr[lane][sent[lane]][req];
          in_req_bank[lane][req] = STORE_BANKS'(1) << item_addr[lane][sent[lane]][req][STORE_BANK_W-1:0];
        end
      end
    end
  end

  // Find each lane's lowest port at each bank
  always_comb begin
    logic [PORTS-1:0] valid;
    logic [PORTS-1:0][ADDR_W-1:0] addr;
    logic [PORTS-1:0][STORE_BANKS-1:0] banks;
    logic [ADDR_W-1:0] port_addr;
    int unsigned bank;
    for (int bank_index = 0; bank_index < STORE_BANKS; bank_index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        asking[bank_index][lane] = 1'b0;
        asking_port[bank_index][lane] = 0;
      end
    end
    bad_requests = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      valid = req_valid[lane];
      addr = req_addr[lane];
      banks = req_bank[lane];
      for (int port = 0; port < PORTS; port++) begin
        if (valid[port]) begin
          port_addr = addr[port];
          bank = 32'(port_addr[STORE_BANK_W-1:0]);
          if (banks[port] != (STORE_BANKS'(1) << bank)) begin
            bad_requests++;
          end
          if (asking[bank][lane]) begin
            bad_requests++;
          end else begin
            asking[bank][lane] = 1'b1;
            asking_port[bank][lane] = port;
          end
        end
      end
    end
  end

  // Grant each bank to one lane, round-robin from the lane past the last winner
  always_comb begin
    int unsigned lane;
    logic found;
    logic [PORTS-1:0] grant;
    for (int l = 0; l < LANES; l++) begin
      req_grant[l] = '0;
    end
    bank_taken = '0;
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      winner[bank] = pointer_q[bank];
      found = 1'b0;
      for (int offset = 0; offset < LANES; offset++) begin
        lane = (int'(pointer_q[bank]) + offset) % LANES;
        if (!found && asking[bank][lane]) begin
          found = 1'b1;
          winner[bank] = 2'(lane);
          grant = req_grant[lane];
          grant[asking_port[bank][lane]] = 1'b1;
          req_grant[lane] = grant;
        end
      end
      bank_taken[bank] = found;
    end
  end

  // Return each granted word two cycles later, held until the port's next read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        pointer_q[bank] <= '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        read_valid_q[lane] <= '0;
      end
    end else begin
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        if (bank_taken[bank]) begin
          pointer_q[bank] <= winner[bank] + 2'd1;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        read_valid_q[lane] <= req_grant[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (req_grant[lane][port]) begin
          read_addr_q[lane][port] <= req_addr[lane][port];
        end
        if (read_valid_q[lane][port]) begin
          resp_data[lane][port] <= word_of(read_addr_q[lane][port]);
        end
      end
    end
  end

  // Count cycles in which one lane asks one bank on two ports, or a port's bank is wrong
  always @(posedge clk) begin
    if (running && (bad_requests != 0)) begin
      lane_conflicts <= lane_conflicts + 1;
    end
  end

  // Take items in and check each one out against its store words
  always @(posedge clk) begin
    logic [ADDR_W-1:0] addr;
    logic [WORD_W-1:0] expected;
    int unsigned index;
    cycle <= cycle + 1;
    for (int lane = 0; lane < LANES; lane++) begin
      ready_state = next_random(ready_state);
      out_ready[lane] <= (ready_percent >= 100) || ((ready_state % 100) < ready_percent);
    end
    if (running) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_valid[lane] && in_ready[lane]) begin
          sent[lane] <= sent[lane] + 1;
        end
        if (out_valid[lane] && out_ready[lane]) begin
          index = received[lane];
          if ((index >= item_count) || (out_meta[lane] != META_W'(index))) begin
            if (errors < 10) begin
              $display("FAIL %0s step: lane %0d item %0d out of order (got %0d)", NAME, lane, index,
                       out_meta[lane]);
            end
            errors <= errors + 1;
          end else begin
            for (int req = 0; req < REQS; req++) begin
              addr = item_addr[lane][index][req];
              expected = word_of(addr);
              if (item_valid[lane][index][req] && (out_data[lane][req] != expected)) begin
                if (errors < 10) begin
                  $display("FAIL %0s step: lane %0d item %0d read %0d wrong word for address %0d",
                           NAME, lane, index, req, addr);
                end
                errors <= errors + 1;
              end
            end
            pop_cycle[lane][index] <= cycle;
          end
          received[lane] <= received[lane] + 1;
        end
      end
    end
  end

  // Build the items of one case for every lane
  task automatic build(input int unsigned which, input int unsigned count);
    int unsigned bank;
    int unsigned reads;
    int unsigned first;
    int unsigned choice;
    int unsigned row;
    logic [STORE_BANKS-1:0] used;
    item_count = count;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int item = 0; item < int'(count); item++) begin
        item_valid[lane][item] = '0;
        used = '0;
        for (int req = 0; req < REQS; req++) begin
          item_addr[lane][item][req] = '0;
        end
        case (which)
          // One read at bank 5 shared by every lane, the rest in banks of the lane's own
          CASE_AIMED: begin
            for (int req = 0; req < REQS; req++) begin
              bank = (req == 0) ? 5 : 8 + lane * 14 + ((item + req) % 14);
              item_valid[lane][item][req] = 1'b1;
              item_addr[lane][item][req] = addr_of(bank, lane * 7 + item);
            end
          end
          // Banks 0 to 2 shared by every lane at every position, rows differing
          CASE_THREE: begin
            for (int req = 0; req < REQS; req++) begin
              bank = (req < 3) ? req : 8 + lane * 14 + ((item + req) % 14);
              item_valid[lane][item][req] = 1'b1;
              item_addr[lane][item][req] = addr_of(bank, lane * 5 + item * 3 + req);
            end
          end
          // Positions alternate between two sets of banks, every bank shared by every lane
          CASE_ALTERNATE: begin
            for (int req = 0; req < REQS; req++) begin
              bank = ((item % 2) * REQS + req) % STORE_BANKS;
              item_valid[lane][item][req] = 1'b1;
              item_addr[lane][item][req] = addr_of(bank, lane * 9 + item);
            end
          end
          // Four items a position with 2, 2, 1 and 1 reads over six shared banks
          CASE_FANOUT: begin
            reads = ((item % 4) < 2) ? 2 : 1;
            first = ((item % 4) < 2) ? (item % 4) * 2 : 4 + (item % 4) - 2;
            for (int req = 0; req < int'(reads); req++) begin
              bank = (first + req + (item / 4)) % 6;
              item_valid[lane][item][req] = 1'b1;
              item_addr[lane][item][req] = addr_of(bank, lane * 11 + item);
            end
          end
          // Three items a position with two reads each over six shared banks
          CASE_PAIRS: begin
            for (int req = 0; req < 2; req++) begin
              bank = ((item % 3) * 2 + req + (item / 3)) % 6;
              item_valid[lane][item][req] = 1'b1;
              item_addr[lane][item][req] = addr_of(bank, lane * 11 + item);
            end
          end
          // Up to REQS reads in distinct banks of a pool of 16 that every lane shares
          CASE_RANDOM: begin
            draw(REQS + 1, reads);
            for (int req = 0; req < REQS; req++) begin
              draw(REQS, choice);
              if (choice < reads) begin
                draw(16, bank);
                while (used[bank]) begin
                  bank = (bank + 1) % 16;
                end
                used[bank] = 1'b1;
                draw(ROWS, row);
                item_valid[lane][item][req] = 1'b1;
                item_addr[lane][item][req] = addr_of(bank, row);
              end
            end
          end
          // Every read of every item at bank 5, past the ruleset limits
          default: begin
            for (int req = 0; req < REQS; req++) begin
              item_valid[lane][item][req] = 1'b1;
              item_addr[lane][item][req] = addr_of(5, lane * 13 + item * REQS + req);
            end
          end
        endcase
      end
    end
  endtask

  // Run the built items through every lane, stopping at a stall
  task automatic run(output logic finished);
    int unsigned last_cycle;
    int unsigned last_total;
    int unsigned total;
    for (int lane = 0; lane < LANES; lane++) begin
      sent[lane] = 0;
      received[lane] = 0;
    end
    errors = 0;
    lane_conflicts = 0;
    @(negedge clk);
    running = 1'b1;
    last_cycle = cycle;
    last_total = 0;
    finished = 1'b0;
    while (!finished && (cycle - last_cycle < STALL_LIMIT)) begin
      @(negedge clk);
      total = 0;
      finished = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        total += received[lane];
        if (received[lane] < item_count) begin
          finished = 1'b0;
        end
      end
      if (total != last_total) begin
        last_total = total;
        last_cycle = cycle;
      end
    end
    running = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // Name each case, with its items a lane, items a position and bound in cycles a position
  function automatic string title_of(input int unsigned which);
    case (which)
      CASE_AIMED: return "case a, one bank shared by every lane";
      CASE_THREE: return "case b, three banks shared by every lane";
      CASE_ALTERNATE: return "case c, two disjoint sets of banks in turn";
      CASE_FANOUT: return "case d, four items a position on shared banks";
      CASE_PAIRS: return "case d, three items a position on shared banks";
      CASE_RANDOM: return "random reads with backpressure";
      CASE_RESET: return "reset in traffic";
      default: return "every read at one bank, past the limits";
    endcase
  endfunction

  function automatic int unsigned count_of(input int unsigned which);
    case (which)
      CASE_FANOUT: return 400;
      CASE_PAIRS, CASE_RANDOM: return 300;
      CASE_ONE_BANK: return 64;
      default: return 200;
    endcase
  endfunction

  function automatic real per_of(input int unsigned which);
    case (which)
      CASE_FANOUT: return 4.0;
      CASE_PAIRS: return 3.0;
      CASE_RANDOM, CASE_RESET: return 0.0;
      default: return 1.0;
    endcase
  endfunction

  // Four items a position is past the three pairs that the ruleset limits allow, so that case
  // reports its rate against no bound
  function automatic real bound_of(input int unsigned which);
    case (which)
      CASE_AIMED, CASE_THREE, CASE_ALTERNATE, CASE_PAIRS: return 4.0;
      CASE_ONE_BANK: return 4.0 * REQS;
      default: return 0.0;
    endcase
  endfunction

  // Check one case's data, and its rate against its bound where it has one
  // The reset case stops the steps with items in flight and checks that they come out of reset
  // empty before it runs the same items again.
  task automatic check_case(input int unsigned which);
    logic finished;
    logic clean;
    real rate;
    logic slow;
    string title;
    int unsigned count;
    title = title_of(which);
    count = count_of(which) / (short_run ? 2 : 1);
    ready_percent = ((which == CASE_RANDOM) || (which == CASE_RESET)) ? 60 : 100;
    build((which == CASE_RESET) ? CASE_RANDOM : which, count);
    clean = 1'b1;
    if (which == CASE_RESET) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sent[lane] = 0;
        received[lane] = 0;
      end
      @(negedge clk);
      running = 1'b1;
      repeat (150) @(negedge clk);
      running = 1'b0;
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        clean &= idle[lane] && (req_valid[lane] == '0) && !out_valid[lane];
      end
      rst_n = 1'b1;
      @(negedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        clean &= idle[lane] && (req_valid[lane] == '0) && !out_valid[lane];
      end
    end
    run(finished);
    if (!finished || !clean) begin
      $display("FAIL %0s step, %0s: stalled with items left, or not empty after reset", NAME,
               title);
      failed++;
      return;
    end
    if ((errors != 0) || (lane_conflicts != 0)) begin
      $display("FAIL %0s step, %0s: %0d wrong items, %0d cycles with a port on a wrong bank",
               NAME, title, errors, lane_conflicts);
      failed++;
    end else begin
      $display("  %0s step, %0s: %0d items a lane, every word in order", NAME, title, count);
      passed++;
    end
    slow = 1'b0;
    for (int lane = 0; (lane < LANES) && (per_of(which) > 0.0); lane++) begin
      rate = real'(pop_cycle[lane][count-1] - pop_cycle[lane][WARM]) / real'(count - 1 - WARM) *
          per_of(which);
      $display("  %0s step, %0s: lane %0d takes %0.3f cycles a position", NAME, title, lane, rate);
      if ((bound_of(which) > 0.0) && (rate > bound_of(which) + 1.0e-6)) begin
        slow = 1'b1;
      end
    end
    if (bound_of(which) > 0.0) begin
      if (slow) begin
        $display("FAIL %0s step, %0s: a lane is slower than %0.2f cycles a position", NAME, title,
                 bound_of(which));
        failed++;
      end else begin
        passed++;
      end
    end
  endtask

  initial begin
    int unsigned cases[8];
    int unsigned case_count;
    rst_n = 1'b0;
    running = 1'b0;
    done = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    errors = 0;
    lane_conflicts = 0;
    item_count = 0;
    ready_percent = 100;
    for (int lane = 0; lane < LANES; lane++) begin
      sent[lane] = 0;
      received[lane] = 0;
    end
    case_count = 0;
`ifdef PPK_IMAGE_OUTSIDE_LIMITS
    cases[case_count++] = CASE_ONE_BANK;
`else
    cases[case_count++] = CASE_AIMED;
    cases[case_count++] = CASE_THREE;
    cases[case_count++] = CASE_ALTERNATE;
    if (FANOUT) begin
      cases[case_count++] = CASE_FANOUT;
      cases[case_count++] = CASE_PAIRS;
    end
    cases[case_count++] = CASE_RANDOM;
    cases[case_count++] = CASE_RESET;
`endif
    // Halve every case for the slowest simulator
    short_run = $test$plusargs("short");
    wait (start);
    random_state = seed * 32'h2545_F491 + 32'd1;
    ready_state = seed * 32'h9E37_79B9 + 32'd7;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    $display("%0s step: %0d ports, %0d reads, %0d items, four lanes", NAME, PORTS, REQS, ENTRIES);
    for (int index = 0; index < int'(case_count); index++) begin
      check_case(cases[index]);
    end
    done = 1'b1;
  end

endmodule
