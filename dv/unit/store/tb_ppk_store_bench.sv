// Store crossbar bench at one store size

module tb_ppk_store_bench #(
    parameter NAME = "literal",
    parameter int unsigned LANE_PORTS = 12,
    parameter int unsigned BANK_DEPTH = 64,
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned LATE_PORT = 4
) (
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);
  import ppk_pkg::*;

  localparam int unsigned BANKS = STORE_BANKS;
  localparam int unsigned BANK_W = STORE_BANK_W;
  localparam int unsigned ROW_W = ADDR_W - BANK_W;
  localparam int unsigned PORTS = LANES * LANE_PORTS;
  localparam int unsigned WORDS = BANKS * BANK_DEPTH;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned SHARED_BANKS = 3;
  localparam int unsigned NONE = 32'hFFFF_FFFF;
  localparam int unsigned PRINT_LIMIT = 10;

  // DUT connections
  logic                                 clk;
  logic                                 rst_n;
  logic        [ PORTS-1:0]             port_req_valid;
  logic        [ PORTS-1:0][ADDR_W-1:0] port_req_addr;
  logic        [ PORTS-1:0][ BANKS-1:0] port_req_bank;
  logic        [ PORTS-1:0]             port_req_grant;
  logic        [ PORTS-1:0][WORD_W-1:0] port_resp_data;
  logic                                 write_valid;
  logic                                 write_ready;
  logic        [ADDR_W-1:0]             write_addr;
  logic        [WORD_W-1:0]             write_data;
  logic        [ PORTS-1:0]             port_req_present;
  logic        [ BANKS-1:0][ LANES-1:0] bank_lane_grant;
  logic        [ BANKS-1:0][ LANES-1:0] bank_lane_winner;
  logic        [ BANKS-1:0]             bank_write;

  // Store contents and port queues
  logic        [WORD_W-1:0]             model             [WORDS];
  logic        [ADDR_W-1:0]             queue_addr        [PORTS] [DEPTH];
  int unsigned                          queue_head        [PORTS];
  int unsigned                          queue_count       [PORTS];
  int unsigned                          port_bound        [PORTS];

  // Reads in flight, checked two cycles after the grant
  logic                                 first_valid       [PORTS];
  logic        [ADDR_W-1:0]             first_addr        [PORTS];
  logic        [WORD_W-1:0]             first_data        [PORTS];
  logic                                 second_valid      [PORTS];
  logic        [ADDR_W-1:0]             second_addr       [PORTS];
  logic        [WORD_W-1:0]             second_data       [PORTS];
  int unsigned                          reads_checked;
  int unsigned                          reads_wrong;

  // Writes
  logic                                 write_taken;
  logic                                 write_stream;
  int unsigned                          write_stream_bank;
  int unsigned                          writes_done;
  int unsigned                          writes_forced;

  // Bank shares, counted until a bank has served a set number of cycles
  logic                                 count_on;
  int unsigned                          count_target;
  int unsigned                          served            [BANKS];
  int unsigned                          lane_grants       [BANKS] [LANES];
  int unsigned                          lane_wins         [BANKS] [LANES];

  // Waits, in cycles including the grant
  logic        [ BANKS-1:0]             lane_request      [LANES];
  int unsigned                          lane_wait         [BANKS] [LANES];
  int unsigned                          lane_wait_max;
  int unsigned                          port_wait         [PORTS];
  int unsigned                          port_wait_max     [PORTS];
  int unsigned                          cycle;

  ppk_store_xbar #(
      .LANES     (LANES),
      .LANE_PORTS(LANE_PORTS),
      .BANKS     (BANKS),
      .BANK_DEPTH(BANK_DEPTH),
      .ADDR_W    (ADDR_W)
  ) u_xbar (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_req_valid  (port_req_valid),
      .port_req_addr   (port_req_addr),
      .port_req_bank   (port_req_bank),
      .port_req_grant  (port_req_grant),
      .port_resp_data  (port_resp_data),
      .write_valid     (write_valid),
      .write_ready     (write_ready),
      .write_addr      (write_addr),
      .write_data      (write_data),
      .port_req_present(port_req_present),
      .bank_lane_grant (bank_lane_grant),
      .bank_lane_winner(bank_lane_winner),
      .bank_write      (bank_write)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record a check
  task automatic check(input logic condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s %s", NAME, message);
    end
  endtask

  function automatic logic [WORD_W-1:0] random_word();
    logic [WORD_W-1:0] word;
    for (int part = 0; part < WORD_W / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] address(input int unsigned bank, input int unsigned row);
    return {ROW_W'(row), BANK_W'(bank)};
  endfunction

  function automatic int unsigned lane_of(input int unsigned port);
    return port / LANE_PORTS;
  endfunction

  // Queue a read on a port
  task automatic push(input int unsigned port, input logic [ADDR_W-1:0] addr);
    queue_addr[port][(queue_head[port]+queue_count[port])%DEPTH] = addr;
    queue_count[port]++;
  endtask

  function automatic logic room(input int unsigned port);
    return queue_count[port] < DEPTH;
  endfunction

  // Drive the ports and the write from the queues, between clock edges
  task automatic drive();
    logic [ PORTS-1:0]             valid;
    logic [ PORTS-1:0][ADDR_W-1:0] addrs;
    logic [ PORTS-1:0][ BANKS-1:0] banks;
    logic [ADDR_W-1:0]             addr;
    for (int port = 0; port < PORTS; port++) begin
      addr = queue_addr[port][queue_head[port]];
      valid[port] = (queue_count[port] != 0);
      addrs[port] = addr;
      banks[port] = BANKS'(1) << addr[BANK_W-1:0];
    end
    port_req_valid = valid;
    port_req_addr  = addrs;
    port_req_bank  = banks;
    if (write_taken || !write_valid) begin
      write_valid = write_stream;
      write_addr  = address(write_stream_bank, $urandom % BANK_DEPTH);
      write_data  = random_word();
      write_taken = 1'b0;
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic drain();
    logic busy;
    write_stream = 1'b0;
    do begin
      next_cycle();
      drive();
      busy = write_valid;
      for (int port = 0; port < PORTS; port++) begin
        busy |= (queue_count[port] != 0) || first_valid[port] || second_valid[port];
      end
    end while (busy);
    repeat (3) begin
      next_cycle();
      drive();
    end
  endtask

  // Sample grants, check returned words and keep the model
  always @(posedge clk) begin
    logic [ADDR_W-1:0] addr;
    logic [ LANES-1:0] granted;
    logic [ LANES-1:0] won;
    logic              forced;
    if (rst_n) begin
      cycle++;
      for (int port = 0; port < PORTS; port++) begin
        if (second_valid[port]) begin
          reads_checked++;
          if (port_resp_data[port] !== second_data[port]) begin
            reads_wrong++;
            if (reads_wrong <= PRINT_LIMIT) begin
              $display("FAIL: %s port %0d address %0d returned the wrong word", NAME, port,
                       second_addr[port]);
            end
          end
        end
        second_valid[port] = first_valid[port];
        second_addr[port]  = first_addr[port];
        second_data[port]  = first_data[port];
        first_valid[port]  = port_req_grant[port];
        if (port_req_grant[port]) begin
          addr = queue_addr[port][queue_head[port]];
          first_addr[port] = addr;
          first_data[port] = model[addr];
          queue_head[port] = (queue_head[port] + 1) % DEPTH;
          queue_count[port]--;
          if (queue_count[port] == 0) begin
            port_bound[port] = NONE;
          end
        end
        if (port_req_present[port] || (port_wait[port] != 0)) begin
          port_wait[port]++;
          if (port_wait[port] > port_wait_max[port]) begin
            port_wait_max[port] = port_wait[port];
          end
        end
        if (port_req_grant[port] || !port_req_valid[port]) begin
          port_wait[port] = 0;
        end
      end

      // Count shares and lane waits
      for (int lane = 0; lane < LANES; lane++) begin
        lane_request[lane] = '0;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (port_req_valid[port]) begin
          lane_request[lane_of(port)] |= port_req_bank[port];
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        granted = bank_lane_grant[bank];
        won = bank_lane_winner[bank];
        if (count_on && (served[bank] < count_target) && (won != '0)) begin
          served[bank]++;
          for (int lane = 0; lane < LANES; lane++) begin
            lane_grants[bank][lane] += granted[lane];
            lane_wins[bank][lane] += won[lane];
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_request[lane][bank]) begin
            lane_wait[bank][lane]++;
            if (lane_wait[bank][lane] > lane_wait_max) begin
              lane_wait_max = lane_wait[bank][lane];
            end
            if (granted[lane]) begin
              lane_wait[bank][lane] = 0;
            end
          end else begin
            lane_wait[bank][lane] = 0;
          end
        end
        if (bank_write[bank]) begin
          forced = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            forced |= lane_request[lane][bank];
          end
          writes_forced += forced;
        end
      end

      if (write_valid && write_ready && !write_taken) begin
        model[write_addr] = write_data;
        writes_done++;
        write_taken = 1'b1;
      end
    end
  end

  task automatic clear_counts();
    for (int bank = 0; bank < BANKS; bank++) begin
      served[bank] = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_grants[bank][lane] = 0;
        lane_wins[bank][lane]   = 0;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      port_wait_max[port] = 0;
    end
    lane_wait_max = 0;
    writes_forced = 0;
  endtask

  // Print and check each lane's share of a bank's served cycles
  task automatic check_shares(input string label, input int unsigned bank);
    string line;
    logic  fair;
    line = $sformatf("%s %s bank %0d, %0d cycles served, lane shares:", NAME, label, bank,
                     served[bank]);
    fair = (served[bank] == count_target);
    for (int lane = 0; lane < LANES; lane++) begin
      line = {line, $sformatf(" %0.3f", real'(lane_grants[bank][lane]) / real'(served[bank]))};
      fair &= (LANES * lane_grants[bank][lane] >= served[bank]);
    end
    $display("%s", line);
    check(fair, $sformatf("%s: a lane got less than 1/%0d of bank %0d", label, LANES, bank));
  endtask

  task automatic check_reads(input string label);
    $display("%s %s: %0d reads checked, %0d wrong, %0d writes", NAME, label, reads_checked,
             reads_wrong, writes_done);
    check(reads_wrong == 0, $sformatf("%s: %0d wrong words", label, reads_wrong));
    reads_checked = 0;
    reads_wrong   = 0;
    writes_done   = 0;
  endtask

  // Fill the store through the write port
  task automatic preload();
    int unsigned missed;
    $display("%s: preload of %0d words", NAME, WORDS);
    missed = 0;
    for (int word = 0; word < WORDS; word++) begin
      next_cycle();
      missed += (word != 0) && !write_taken;
      write_valid = 1'b1;
      write_addr  = ADDR_W'(word);
      write_data  = random_word();
      write_taken = 1'b0;
    end
    next_cycle();
    missed += !write_taken;
    write_valid = 1'b0;
    writes_done = 0;
    check(missed == 0, $sformatf("preload: %0d writes not taken in their cycle", missed));
  endtask

  // Case (a): every port of every lane asks one bank, then with forced writes
  task automatic case_one_bank(input int unsigned bank, input int unsigned cycles);
    int unsigned wait_plain;
    $display("%s (a): every port asks bank %0d for %0d cycles", NAME, bank, 2 * cycles);
    clear_counts();
    count_target = cycles;
    for (int phase = 0; phase < 2; phase++) begin
      write_stream = (phase == 1);
      write_stream_bank = bank;
      count_on = 1'b0;
      for (int step = 0; (step < 8) || (served[bank] < count_target); step++) begin
        next_cycle();
        for (int port = 0; port < PORTS; port++) begin
          while (room(port)) begin push(port, address(bank, $urandom % BANK_DEPTH));
              end
        end
        drive();
        count_on = (step >= 8);
      end
      count_on = 1'b0;
      write_stream = 1'b0;
      if (phase == 0) begin
        check_shares("(a)", bank);
        wait_plain = lane_wait_max;
        $display("%s (a): longest lane wait %0d cycles", NAME, lane_wait_max);
        check(lane_wait_max <= LANES, "(a): lane waited past its turn");
        clear_counts();
      end else begin
        check_shares("(a) with writes", bank);
        $display("%s (a) with writes: %0d forced writes, longest lane wait %0d cycles", NAME,
                 writes_forced, lane_wait_max);
        check(writes_forced > cycles / 20, "(a): too few forced writes");
        check(lane_wait_max <= LANES + 1, "(a): lane waited past its turn and a write");
      end
    end
    drain();
    check_reads("(a)");
  endtask

  // Case (b): three banks, each read by every lane at every position, rows differing by lane
  task automatic case_three_banks(input int unsigned cycles);
    int unsigned banks    [SHARED_BANKS];
    int unsigned positions[       LANES];
    int unsigned bound;
    int unsigned free;
    int unsigned window;
    logic        ready;
    banks[0] = 7;
    banks[1] = 20;
    banks[2] = BANKS - 1;
    $display("%s (b): banks %0d, %0d and %0d read by every lane at every position", NAME, banks[0],
             banks[1], banks[2]);
    clear_counts();
    count_target = cycles;
    window = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      positions[lane] = 0;
    end
    for (int step = 0; (step < 8) || (served[banks[0]] < count_target); step++) begin
      next_cycle();
      for (int lane = 0; lane < LANES; lane++) begin
        // Take a position when each bank has a port with room, bound or free
        ready = 1'b1;
        free  = 0;
        for (int index = 0; index < LANE_PORTS; index++) begin
          free += (port_bound[lane*LANE_PORTS+index] == NONE);
        end
        for (int shared = 0; shared < SHARED_BANKS; shared++) begin
          bound = NONE;
          for (int index = 0; index < LANE_PORTS; index++) begin
            if (port_bound[lane*LANE_PORTS+index] == banks[shared]) begin
              bound = lane * LANE_PORTS + index;
            end
          end
          if (bound == NONE) begin
            ready &= (free != 0);
            free = (free == 0) ? 0 : free - 1;
          end else begin
            ready &= room(bound);
          end
        end
        if (ready) begin
          for (int shared = 0; shared < SHARED_BANKS; shared++) begin
            bound = NONE;
            for (int index = 0; index < LANE_PORTS; index++) begin
              if (port_bound[lane*LANE_PORTS+index] == banks[shared]) begin
                bound = lane * LANE_PORTS + index;
              end
            end
            while (bound == NONE) begin
              free = lane * LANE_PORTS + $urandom % LANE_PORTS;
              if (port_bound[free] == NONE) begin
                bound = free;
                port_bound[bound] = banks[shared];
              end
            end
            push(bound, address(banks[shared], LANES * ($urandom % (BANK_DEPTH / LANES)) + lane));
          end
          if (count_on) begin
            positions[lane]++;
          end
        end
      end
      drive();
      window += count_on;
      count_on = (step >= 8) && (served[banks[0]] < count_target);
    end
    count_on = 1'b0;
    for (int shared = 0; shared < SHARED_BANKS; shared++) begin
      check_shares("(b)", banks[shared]);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      $display("%s (b): lane %0d took %0d positions in %0d cycles, %0.2f cycles a position", NAME,
               lane, positions[lane], window, real'(window) / real'(positions[lane]));
      check((positions[lane] + 1) * LANES >= window, "(b): a lane fell below one position a turn");
    end
    $display("%s (b): longest lane wait %0d cycles", NAME, lane_wait_max);
    check(lane_wait_max <= LANES, "(b): lane waited past its turn");
    drain();
    check_reads("(b)");
  endtask

  // Case (c): a lane's early and late port at one bank, the early one with a gap between
  // its reads, while the other lanes ask the bank every cycle
  task automatic case_slot_change(input int unsigned bank, input int unsigned trials);
    int unsigned early_wait;
    int unsigned late_wait;
    int unsigned gap;
    $display("%s (c): ports 0 and %0d of lane 0 at bank %0d, other lanes on it every cycle", NAME,
             LATE_PORT, bank);
    clear_counts();
    early_wait = 0;
    late_wait  = 0;
    for (int trial = 0; trial < trials; trial++) begin
      gap = $urandom % LANES;

      // Keep the other lanes on the bank through the trial
      for (int step = 0; step <= gap; step++) begin
        next_cycle();
        for (int lane = 1; lane < LANES; lane++) begin
          while (room(lane * LANE_PORTS)) begin push(lane * LANE_PORTS, address(bank, 8 + lane));
              end
        end
        drive();
      end

      // Queue the old word and the new index read together
      next_cycle();
      push(0, address(bank, 3));
      push(LATE_PORT, address(bank, 28 % BANK_DEPTH));
      for (int lane = 1; lane < LANES; lane++) begin
        while (room(lane * LANE_PORTS)) begin push(lane * LANE_PORTS, address(bank, 8 + lane));
            end
      end
      drive();

      // Leave the early port empty for one cycle after its grant, then give it two reads
      while (queue_count[0] != 0) begin
        next_cycle();
        for (int lane = 1; lane < LANES; lane++) begin
          while (room(lane * LANE_PORTS)) begin push(lane * LANE_PORTS, address(bank, 8 + lane));
              end
        end
        drive();
      end
      next_cycle();
      for (int lane = 1; lane < LANES; lane++) begin
        while (room(lane * LANE_PORTS)) begin push(lane * LANE_PORTS, address(bank, 8 + lane));
            end
      end
      push(0, address(bank, 5));
      push(0, address(bank, 7));
      drive();
      while ((queue_count[0] != 0) || (queue_count[LATE_PORT] != 0)) begin
        next_cycle();
        for (int lane = 1; lane < LANES; lane++) begin
          while (room(lane * LANE_PORTS)) begin push(lane * LANE_PORTS, address(bank, 8 + lane));
              end
        end
        drive();
      end
    end
    drain();
    early_wait = port_wait_max[0];
    late_wait  = port_wait_max[LATE_PORT];
    $display("%s (c): %0d trials, longest wait from presentation: port 0 %0d, port %0d %0d cycles",
             NAME, trials, early_wait, LATE_PORT, late_wait);
    check(late_wait <= LANES, "(c): late port waited past its turn after its presentation");
    check(early_wait <= LANES, "(c): early port waited past its turn after its presentation");
    check_reads("(c)");
  endtask

  // Shared rows: lanes 0 and 1 read one row sequence, lanes 2 and 3 rows of their own
  task automatic case_shared_rows(input int unsigned bank, input int unsigned cycles);
    int unsigned sequence_index[LANES];
    int unsigned shared_grants;
    int unsigned row;
    $display("%s (d): lanes 0 and 1 read the same rows of bank %0d", NAME, bank);
    clear_counts();
    count_target = cycles;
    for (int lane = 0; lane < LANES; lane++) begin
      sequence_index[lane] = 0;
    end
    for (int step = 0; (step < 8) || (served[bank] < count_target); step++) begin
      next_cycle();
      for (int lane = 0; lane < LANES; lane++) begin
        while (room(
            lane * LANE_PORTS
        )) begin
          if (lane < 2) begin
            row = (sequence_index[lane] * 37 + 11) % (BANK_DEPTH / LANES) * LANES;
          end else begin
            row = LANES * ($urandom % (BANK_DEPTH / LANES)) + lane;
          end
          sequence_index[lane]++;
          push(lane * LANE_PORTS, address(bank, row));
        end
      end
      drive();
      count_on = (step >= 8);
    end
    count_on = 1'b0;
    check_shares("(d)", bank);
    shared_grants = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      shared_grants += lane_grants[bank][lane] - lane_wins[bank][lane];
    end
    $display("%s (d): %0d grants by a shared row", NAME, shared_grants);
    check(shared_grants > cycles / 4, "(d): shared rows were not served together");
    drain();
    check_reads("(d)");
  endtask

  // Random reads over every bank with random writes
  task automatic case_random(input int unsigned cycles);
    $display("%s (e): random reads and writes over every bank for %0d cycles", NAME, cycles);
    clear_counts();
    for (int step = 0; step < cycles; step++) begin
      next_cycle();
      for (int port = 0; port < PORTS; port++) begin
        if (room(port) && ($urandom % 4 == 0)) begin
          if ((queue_count[port] != 0) && ($urandom % 2 == 0)) begin
            push(port, address(queue_addr[port][queue_head[port]] % BANKS, $urandom % BANK_DEPTH));
          end else begin
            push(port, ADDR_W'($urandom % WORDS));
          end
        end
      end
      write_stream = ($urandom % 8 == 0);
      write_stream_bank = $urandom % BANKS;
      drive();
    end
    drain();
    $display("%s (e): longest lane wait %0d cycles, %0d forced writes", NAME, lane_wait_max,
             writes_forced);
    check(lane_wait_max <= LANES + 1, "(e): lane waited past its turn and a write");
    check_reads("(e)");
  endtask

  initial begin
    done              = 1'b0;
    passed            = 0;
    failed            = 0;
    rst_n             = 1'b0;
    cycle             = 0;
    write_valid       = 1'b0;
    write_addr        = '0;
    write_data        = '0;
    write_taken       = 1'b0;
    write_stream      = 1'b0;
    write_stream_bank = 0;
    writes_done       = 0;
    count_on          = 1'b0;
    count_target      = 0;
    reads_checked     = 0;
    reads_wrong       = 0;
    for (int port = 0; port < PORTS; port++) begin
      queue_head[port]   = 0;
      queue_count[port]  = 0;
      port_bound[port]   = NONE;
      first_valid[port]  = 1'b0;
      second_valid[port] = 1'b0;
      port_wait[port]    = 0;
      queue_addr[port][0] = '0;
      queue_addr[port][1] = '0;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_wait[bank][lane] = 0;
      end
    end
    clear_counts();
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    preload();
    case_one_bank(5, 2000);
    case_three_banks(2000);
    case_slot_change(40, 24);
    case_shared_rows(33, 1000);
    case_random(3000);
    $display("%s: %0d passed, %0d failed", NAME, passed, failed);
    done = 1'b1;
  end

endmodule
