// Store read step with ports bound to banks

module ppk_verify_read
  import ppk_pkg::*;
#(
    parameter int unsigned PORTS = 1,
    parameter int unsigned REQS = 1,
    parameter int unsigned META_W = 8,
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    // Items with up to REQS word reads, each with its one-hot bank, formed by the caller
    // in the stage before
    input  logic                               in_valid,
    output logic                               in_ready,
    input  logic [META_W-1:0]                  in_meta,
    input  logic [  REQS-1:0]                  in_req_valid,
    input  logic [  REQS-1:0][     ADDR_W-1:0] in_req_addr,
    input  logic [  REQS-1:0][STORE_BANKS-1:0] in_req_bank,

    // Store ports
    output logic [PORTS-1:0]             port_req_valid,
    output logic [PORTS-1:0][ADDR_W-1:0] port_req_addr,
    output logic [PORTS-1:0][STORE_BANKS-1:0] port_req_bank,
    input  logic [PORTS-1:0]             port_req_grant,
    input  logic [PORTS-1:0][WORD_W-1:0] port_resp_data,

    // Items with their words, in order
    output logic                          out_valid,
    input  logic                          out_ready,
    output logic [META_W-1:0]             out_meta,
    output logic [  REQS-1:0][WORD_W-1:0] out_data,

    output logic idle
);

  localparam int unsigned PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned REQ_W = (REQS > 1) ? $clog2(REQS) : 1;
  localparam int unsigned BANK_W = STORE_BANK_W;
  localparam int unsigned PORT_DEPTH = 2;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned RANK_W = $clog2(REQS + PORTS + 1);

  typedef struct packed {
    logic [PTR_W-1:0]  entry;
    logic [REQ_W-1:0]  req;
    logic [ADDR_W-1:0] addr;
  } read_t;

  typedef struct packed {
    read_t             read;
    logic [BANK_W-1:0] bank;
  } bound_read_t;

  // Items in order with their reads and words
  logic        [ META_W-1:0]                         meta_q            [ENTRIES];
  logic        [   REQS-1:0][WORD_W-1:0]             data_q            [ENTRIES];
  logic        [   REQS-1:0][ADDR_W-1:0]             addr_q            [ENTRIES];
  logic        [   REQS-1:0][BANK_W-1:0]             bank_q            [ENTRIES];
  logic        [ENTRIES-1:0][  REQS-1:0]             outstanding_q;
  logic        [ENTRIES-1:0][  REQS-1:0]             unplaced_q;
  logic        [ENTRIES-1:0]                         queued_q;
  logic        [ENTRIES-1:0]                         head_q;
  logic        [ENTRIES-1:0]                         tail_q;
  logic        [ENTRIES-1:0]                         place_q;
  logic        [COUNT_W-1:0]                         count_q;
  logic        [   REQS-1:0][BANK_W-1:0]             in_bank_index;
  logic                                              push;
  logic                                              pop;

  // Oldest item with unplaced reads
  logic                                              place_valid;
  logic        [  PTR_W-1:0]                         place_index;
  logic        [   REQS-1:0]                         place_unplaced;
  bound_read_t [   REQS-1:0]                         place_read;
  logic        [   REQS-1:0][BANK_W-1:0]             place_bank;
  logic        [   REQS-1:0][STORE_BANKS-1:0]        place_onehot;
  logic        [   REQS-1:0]                         place_done_read;
  logic                                              place_done;

  // Placement decided from flops
  logic        [REQS*PORTS-1:0]                      read_join;
  logic        [   REQS-1:0]                         read_candidate;
  logic        [   REQS-1:0]                         read_early;
  logic        [REQS*PORTS-1:0]                      read_late_slot;
  logic        [  PORTS-1:0]                         port_join;
  read_t       [  PORTS-1:0]                         port_join_read;
  logic        [  PORTS-1:0]                         port_early;
  bound_read_t [  PORTS-1:0]                         port_early_read;
  logic        [  PORTS-1:0][STORE_BANKS-1:0]        port_early_onehot;
  logic        [  PORTS-1:0]                         port_late_ready;
  logic        [  PORTS-1:0]                         late_slot_valid;
  bound_read_t [  PORTS-1:0]                         late_slot_read;
  logic        [  PORTS-1:0][STORE_BANKS-1:0]        late_slot_onehot;

  // Placement that follows this cycle's grants
  logic        [  PORTS-1:0]                         port_late_free;
  logic        [  PORTS-1:0]                         port_late;
  bound_read_t [  PORTS-1:0]                         port_late_read;
  logic        [  PORTS-1:0][STORE_BANKS-1:0]        port_late_onehot;
  logic        [  PORTS-1:0]                         late_more;
  logic        [ RANK_W-1:0]                         late_count;
  logic                                              place_ready;

  // Ports, each bound to one bank while it holds reads
  logic        [  PORTS-1:0][FIFO_PTR_W-1:0]         read_ptr_q;
  logic        [  PORTS-1:0][FIFO_PTR_W-1:0]         write_ptr_q;
  logic        [  PORTS-1:0][BANK_W-1:0]             port_bank_q;
  logic        [  PORTS-1:0][STORE_BANKS-1:0]        port_bank_onehot_q;
  logic        [  PORTS-1:0]                         port_busy_q;
  logic        [  PORTS-1:0]                         port_full_q;
  logic        [  PORTS-1:0]                         port_busy;
  logic        [  PORTS-1:0]                         port_full;
  logic        [  PORTS-1:0]                         port_pop;
  logic        [  PORTS-1:0]                         port_push;
  read_t       [  PORTS-1:0]                         port_head;

  // Returns in flight
  logic        [  PORTS-1:0]                         tag_first_valid_q;
  read_t       [  PORTS-1:0]                         tag_first_q;
  logic        [  PORTS-1:0]                         tag_second_valid_q;
  read_t       [  PORTS-1:0]                         tag_second_q;
  logic        [  PORTS-1:0][PTR_W-1:0]              return_entry;
  logic        [  PORTS-1:0][REQ_W-1:0]              return_req;
  logic        [ENTRIES*REQS-1:0]                    returned;

  // Count the set places of up to 16 reads or ports in a tree of adders
  function automatic logic [RANK_W-1:0] count_ones(input logic [15:0] value);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int index = 0; index < 8; index++) begin
      pairs[index] = 2'(value[2*index]) + 2'(value[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      quads[index] = 3'(pairs[2*index]) + 3'(pairs[2*index+1]);
    end
    for (int index = 0; index < 2; index++) begin
      octets[index] = 4'(quads[2*index]) + 4'(quads[2*index+1]);
    end
    return RANK_W'(octets[0]) + RANK_W'(octets[1]);
  endfunction

  // Count the set places of up to 16 reads or ports as a one-hot value, a chain of shifts
  // that the compares below take with an AND-OR in place of an adder tree and an equality
  function automatic logic [16:0] count_onehot(input logic [15:0] value);
    logic [16:0] result;
    result = 17'd1;
    for (int index = 0; index < 16; index++) begin
      if (value[index]) begin
        result = result << 1;
      end
    end
    return result;
  endfunction

  // Step a one-hot pointer, from the last entry back to the first, so that no pointer value
  // names a place past the end of a table whose size is not a power of two
  function automatic logic [ENTRIES-1:0] next_ptr(input logic [ENTRIES-1:0] ptr);
    return (ptr << 1) | (ptr >> (ENTRIES - 1));
  endfunction

  // Number each read's bank as the item enters, each index bit an OR of the banks that have it
  always_comb begin
    logic [STORE_BANKS-1:0] onehot;
    logic [STORE_BANKS-1:0] with_bit;
    logic [BANK_W-1:0] index;
    for (int req = 0; req < REQS; req++) begin
      onehot = in_req_bank[req];
      for (int bit_index = 0; bit_index < BANK_W; bit_index++) begin
        for (int bank = 0; bank < STORE_BANKS; bank++) begin
          with_bit[bank] = ((bank >> bit_index) & 1) != 0;
        end
        index[bit_index] = (onehot & with_bit) != '0;
      end
      in_bank_index[req] = index;
    end
  end

  // Select the head entry
  always_comb begin
    logic [REQS-1:0] head_outstanding;
    head_outstanding = '0;
    out_meta = '0;
    out_data = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (head_q[entry]) begin
        head_outstanding = head_outstanding | outstanding_q[entry];
        out_meta = out_meta | meta_q[entry];
        out_data = out_data | data_q[entry];
      end
    end
    out_valid = (count_q != '0) && (head_outstanding == '0);
  end

  assign in_ready = (count_q != COUNT_W'(ENTRIES));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign idle = (count_q == '0);

  // Select the oldest item with unplaced reads
  always_comb begin
    logic [REQS-1:0][ADDR_W-1:0] addr;
    logic [REQS-1:0][BANK_W-1:0] bank;
    bound_read_t value;
    place_valid = (place_q & queued_q) != '0;
    place_index = '0;
    place_unplaced = '0;
    addr = '0;
    bank = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (place_q[entry]) begin
        place_index = place_index | PTR_W'(entry);
        place_unplaced = place_unplaced | unplaced_q[entry];
        addr = addr | addr_q[entry];
        bank = bank | bank_q[entry];
      end
    end
    if (!place_valid) begin
      place_unplaced = '0;
    end
    for (int req = 0; req < REQS; req++) begin
      value.read.entry = place_index;
      value.read.req = REQ_W'(req);
      value.read.addr = addr[req];
      value.bank = bank[req];
      place_read[req] = value;
      place_onehot[req] = STORE_BANKS'(1) << bank[req];
    end
    place_bank = bank;
  end

  // Present each port's oldest read
  // The oldest read, busy and full are kept in flops of their own beside the FIFO, so that
  // the store's grant logic starts at flops and not at the pointer compare and read mux.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    read_t fifo_q     [PORT_DEPTH];
    read_t oldest_q;
    read_t write_value;
    logic  read_place;
    logic  write_place;

    assign read_place = read_ptr_q[port][0];
    assign write_place = write_ptr_q[port][0];
    assign port_busy[port] = port_busy_q[port];
    assign port_full[port] = port_full_q[port];
    assign port_head[port] = oldest_q;
    assign port_req_valid[port] = port_busy[port];
    assign port_req_addr[port] = oldest_q.addr;
    assign port_req_bank[port] = port_bank_onehot_q[port];
    assign port_pop[port] = port_busy[port] && port_req_grant[port];
    assign port_push[port] = port_join[port] || port_early[port] || port_late[port];

    // Write a joining read, the first read of a new bank, or the candidate lined up for a
    // port whose last read may be granted
    // The last write goes to the free place whether or not the grant comes, so that the grant
    // steers only the data and the write pointer.
    assign write_value = port_join[port] ? port_join_read[port] :
                         port_early[port] ? port_early_read[port].read : port_late_read[port].read;

    always_ff @(posedge clk) begin
      if (port_join[port] || port_early[port] || port_late_ready[port]) begin
        fifo_q[write_place] <= write_value;
      end
    end

    // Move the oldest read on: the second place after a pop of a full port, or the new read
    // when the port is empty or empties now
    always_ff @(posedge clk) begin
      if (port_full[port] && port_pop[port]) begin
        oldest_q <= fifo_q[~read_place];
      end else if (port_push[port] && (!port_busy[port] || port_pop[port])) begin
        oldest_q <= write_value;
      end
    end

    // Take the bank of the new read
    // A port freed with no candidate left loads a bank it never presents, since it is empty.
    always_ff @(posedge clk) begin
      if (port_early[port]) begin
        port_bank_q[port] <= port_early_read[port].bank;
        port_bank_onehot_q[port] <= port_early_onehot[port];
      end else if (port_late_free[port]) begin
        port_bank_q[port] <= port_late_read[port].bank;
        port_bank_onehot_q[port] <= port_late_onehot[port];
      end
    end
  end

  // Step the FIFO pointers, each with a wrap bit, and the fill flags
  // A full port never takes a read, and a port that pops and takes one keeps its level.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      port_busy_q <= '0;
      port_full_q <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (port_pop[port]) begin
          read_ptr_q[port] <= read_ptr_q[port] + 1'b1;
        end
        if (port_push[port]) begin
          write_ptr_q[port] <= write_ptr_q[port] + 1'b1;
        end
        port_busy_q[port] <= port_push[port] || (port_busy[port] && (port_full[port] || !port_pop[port]));
        port_full_q[port] <= (port_full[port] && !port_pop[port]) ||
                             (port_busy[port] && port_push[port] && !port_pop[port]);
      end
    end
  end

  // Join reads to the ports bound to their banks, and rank the reads of unbound banks
  // A second unplaced read of one bank waits, so that one cycle never places two reads at
  // one port and no two candidates name one bank.
  always_comb begin
    logic [REQS-1:0] behind;
    logic [REQS*PORTS-1:0] hit;
    logic [REQS-1:0][16:0] rank;
    logic [PORTS-1:0][16:0] early_rank;
    logic [16:0] early_onehot;
    logic [RANK_W-1:0] count;
    logic [RANK_W-1:0] early_count;
    logic [REQS-1:0] below_req;
    logic [PORTS-1:0] below_port;
    logic [PORTS-1:0] port_free;
    for (int req = 0; req < REQS; req++) begin
      behind[req] = 1'b0;
      for (int other = 0; other < REQS; other++) begin
        if ((other < req) && place_unplaced[other] && (place_bank[other] == place_bank[req])) begin
          behind[req] = 1'b1;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        hit[req*PORTS+port] = place_unplaced[req] && port_busy[port] &&
                              (port_bank_q[port] == place_bank[req]);
        read_join[req*PORTS+port] = hit[req*PORTS+port] && !port_full[port] && !behind[req];
      end
      read_candidate[req] = place_unplaced[req] && !behind[req] && (hit[req*PORTS+:PORTS] == '0);
    end

    port_join = '0;
    port_join_read = '0;
    for (int req = 0; req < REQS; req++) begin
      for (int port = 0; port < PORTS; port++) begin
        if (read_join[req*PORTS+port]) begin
          port_join[port] = 1'b1;
          port_join_read[port] = port_join_read[port] | place_read[req].read;
        end
      end
    end

    // Count ranks with one tree per place, since a running sum would chain its adders
    for (int req = 0; req < REQS; req++) begin
      for (int other = 0; other < REQS; other++) begin
        below_req[other] = (other < req);
      end
      rank[req] = count_onehot(16'(read_candidate & below_req));
    end
    count = count_ones(16'(read_candidate));

    port_free = ~port_busy;
    for (int port = 0; port < PORTS; port++) begin
      for (int other = 0; other < PORTS; other++) begin
        below_port[other] = (other < port);
      end
      early_rank[port] = count_onehot(16'(port_free & below_port));
    end
    early_count = count_ones(16'(port_free));
    early_onehot = count_onehot(16'(port_free));

    // Hand the candidates to the empty ports in rank order
    port_early = '0;
    port_early_read = '0;
    port_early_onehot = '0;
    read_early = '0;
    for (int port = 0; port < PORTS; port++) begin
      for (int req = 0; req < REQS; req++) begin
        if (!port_busy[port] && read_candidate[req] && ((rank[req] & early_rank[port]) != '0)) begin
          port_early[port] = 1'b1;
          port_early_read[port] = port_early_read[port] | place_read[req];
          port_early_onehot[port] = port_early_onehot[port] | place_onehot[req];
          read_early[req] = 1'b1;
        end
      end
    end

    // Line up the rest for the ports whose last read may be granted
    late_slot_valid = '0;
    late_slot_read = '0;
    late_slot_onehot = '0;
    read_late_slot = '0;
    for (int slot = 0; slot < PORTS; slot++) begin
      for (int req = 0; req < REQS; req++) begin
        if (read_candidate[req] && ((rank[req] & (early_onehot << slot)) != '0)) begin
          late_slot_valid[slot] = 1'b1;
          late_slot_read[slot] = late_slot_read[slot] | place_read[req];
          late_slot_onehot[slot] = late_slot_onehot[slot] | place_onehot[req];
          read_late_slot[req*PORTS+slot] = 1'b1;
        end
      end
    end

    for (int port = 0; port < PORTS; port++) begin
      port_late_ready[port] = port_busy[port] && !port_full[port] && !port_join[port];
    end

    // Find whether the item is placed once the lined-up candidates are all taken
    late_count = (count > early_count) ? count - early_count : '0;
    place_ready = place_valid;
    for (int req = 0; req < REQS; req++) begin
      if (place_unplaced[req] && (read_join[req*PORTS+:PORTS] == '0) && !read_candidate[req]) begin
        place_ready = 1'b0;
      end
    end
  end

  // Rebind the ports whose last read is granted now, so that they request in the next cycle
  // This is the one grant-dependent part of the placement: a prefix count of the freed ports
  // and a select of the lined-up candidate.
  always_comb begin
    logic [      16:0] freed;
    logic [RANK_W-1:0] freed_all;
    logic [ PORTS-1:0] lower;
    port_late = '0;
    port_late_read = '0;
    port_late_onehot = '0;
    for (int port = 0; port < PORTS; port++) begin
      port_late_free[port] = port_late_ready[port] && port_req_grant[port];
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int other = 0; other < PORTS; other++) begin
        lower[other] = (other < port);
      end
      freed = count_onehot(16'(port_late_free & lower));
      for (int slot = 0; slot < PORTS; slot++) begin
        if (freed[slot]) begin
          port_late[port] = port_late[port] | (port_late_free[port] && late_slot_valid[slot]);
          port_late_read[port] = port_late_read[port] | late_slot_read[slot];
          port_late_onehot[port] = port_late_onehot[port] | late_slot_onehot[slot];
        end
      end
    end
    freed_all = count_ones(16'(port_late_free));
    for (int slot = 0; slot < PORTS; slot++) begin
      late_more[slot] = (freed_all > RANK_W'(slot));
    end
    for (int req = 0; req < REQS; req++) begin
      place_done_read[req] = (read_join[req*PORTS+:PORTS] != '0) || read_early[req] ||
                             ((read_late_slot[req*PORTS+:PORTS] & late_more) != '0);
    end
    place_done = place_ready && (freed_all >= late_count);
  end

  // Follow each grant to its return cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_first_valid_q  <= '0;
      tag_second_valid_q <= '0;
    end else begin
      tag_first_valid_q  <= port_pop;
      tag_second_valid_q <= tag_first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tag_first_q  <= port_head;
    tag_second_q <= tag_first_q;
  end

  // Decode each return to its entry and read, bit (entry, read) of the item table
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      return_entry[port] = tag_second_q[port].entry;
      return_req[port] = tag_second_q[port].req;
    end
    returned = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (tag_second_valid_q[port]) begin
        returned = returned | ((ENTRIES * REQS)'(1) << (int'(return_entry[port]) * REQS + int'(return_req[port])));
      end
    end
  end

  // Track items, the reads each has still to place and the reads it still waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= ENTRIES'(1);
      tail_q <= ENTRIES'(1);
      place_q <= ENTRIES'(1);
      count_q <= '0;
      queued_q <= '0;
      unplaced_q <= '0;
      outstanding_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (push && tail_q[entry]) begin
          outstanding_q[entry] <= in_req_valid;
          unplaced_q[entry] <= in_req_valid;
          queued_q[entry] <= 1'b1;
        end else begin
          outstanding_q[entry] <= outstanding_q[entry] & ~returned[entry*REQS+:REQS];
          if (place_q[entry] && place_valid) begin
            unplaced_q[entry] <= unplaced_q[entry] & ~place_done_read;
          end
          if (place_q[entry] && place_done) begin
            queued_q[entry] <= 1'b0;
          end
        end
      end
      if (push) begin
        tail_q <= next_ptr(tail_q);
      end
      if (pop) begin
        head_q <= next_ptr(head_q);
      end
      if (place_done) begin
        place_q <= next_ptr(place_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Store item fields, read addresses and returned words
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (push && tail_q[entry]) begin
        meta_q[entry] <= in_meta;
        addr_q[entry] <= in_req_addr;
        bank_q[entry] <= in_bank_index;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (tag_second_valid_q[port]) begin
        data_q[return_entry[port]][return_req[port]] <= port_resp_data[port];
      end
    end
  end

endmodule
