// In-order store read step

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

    // Items with up to REQS word reads, read r on port r mod PORTS, each with its
    // one-hot bank, folded by the caller in the stage before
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
  localparam int unsigned SHARE = (REQS + PORTS - 1) / PORTS;
  localparam int unsigned SHARE_SLOTS = 1 << $clog2(SHARE);
  localparam int unsigned QUEUE_DEPTH = 1 << $clog2(ENTRIES * SHARE_SLOTS);
  localparam int unsigned QUEUE_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_PTR_W = QUEUE_W + 1;

  typedef struct packed {
    logic [PTR_W-1:0]       entry;
    logic [REQ_W-1:0]       req;
    logic [STORE_BANKS-1:0] bank;
    logic [ADDR_W-1:0]      addr;
  } read_t;

  // Items in order with their words
  logic  [ META_W-1:0]             meta_q            [ENTRIES];
  logic  [   REQS-1:0][WORD_W-1:0] data_q            [ENTRIES];
  logic  [ENTRIES-1:0][  REQS-1:0] outstanding_q;
  logic  [ENTRIES-1:0]             head_q;
  logic  [ENTRIES-1:0]             tail_q;
  logic  [  PTR_W-1:0]             tail_index;
  logic  [COUNT_W-1:0]             count_q;
  logic                            push;
  logic                            pop;

  // Returns in flight
  logic  [  PORTS-1:0]             queue_pop;
  read_t [  PORTS-1:0]             queue_head;
  logic  [  PORTS-1:0]             tag_first_valid_q;
  read_t [  PORTS-1:0]             tag_first_q;
  logic  [  PORTS-1:0]             tag_second_valid_q;
  read_t [  PORTS-1:0]             tag_second_q;
  logic  [ENTRIES*REQS-1:0]        returned;
  logic  [ENTRIES*REQS*PORTS-1:0]  returned_port;

  // Step a one-hot pointer, from the last entry back to the first, so that no pointer value
  // names a place past the end of a table whose size is not a power of two
  function automatic logic [ENTRIES-1:0] next_ptr(input logic [ENTRIES-1:0] ptr);
    return (ptr << 1) | (ptr >> (ENTRIES - 1));
  endfunction

  // Number the tail entry for the read tags
  always_comb begin
    tail_index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (tail_q[entry]) begin
        tail_index = tail_index | PTR_W'(entry);
      end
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

  // One read queue per port, read r of an item on port r mod PORTS
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    read_t                      queue_q     [QUEUE_DEPTH];
    logic  [  QUEUE_PTR_W-1:0] read_ptr_q;
    logic  [  QUEUE_PTR_W-1:0] write_ptr_q;
    logic  [        SHARE-1:0] share_valid;
    read_t                      share_read  [      SHARE];
    logic  [QUEUE_COUNT_W-1:0] share_count;

    // Pack the item's reads of this port in order
    // Count in a local, so the block is not sensitive to its own output
    always_comb begin
      read_t                    value;
      logic [QUEUE_COUNT_W-1:0] count;
      count = '0;
      share_valid = '0;
      for (int slot = 0; slot < SHARE; slot++) begin
        share_read[slot] = '0;
      end
      for (int req = port; req < REQS; req += PORTS) begin
        value.entry = tail_index;
        value.req = REQ_W'(req);
        value.addr = in_req_addr[req];
        value.bank = in_req_bank[req];
        for (int slot = 0; slot < SHARE; slot++) begin
          if (in_req_valid[req] && (count == QUEUE_COUNT_W'(slot))) begin
            share_valid[slot] = 1'b1;
            share_read[slot] = value;
          end
        end
        count = count + QUEUE_COUNT_W'(in_req_valid[req]);
      end
      share_count = count;
    end

    // Present the head; a grant pops it
    // Pointers carry a wrap bit, so the grant, which arrives late through the crossbar,
    // only steps the read pointer and needs no count.
    assign queue_head[port] = queue_q[read_ptr_q[QUEUE_W-1:0]];
    assign port_req_valid[port] = (read_ptr_q != write_ptr_q);
    assign port_req_addr[port] = queue_head[port].addr;
    assign port_req_bank[port] = queue_head[port].bank;
    assign queue_pop[port] = port_req_valid[port] && port_req_grant[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q  <= '0;
        write_ptr_q <= '0;
      end else begin
        if (queue_pop[port]) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
        if (push) begin
          write_ptr_q <= write_ptr_q + QUEUE_PTR_W'(share_count);
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int slot = 0; slot < SHARE; slot++) begin
        if (push && share_valid[slot]) begin
          queue_q[write_ptr_q[QUEUE_W-1:0]+QUEUE_W'(slot)] <= share_read[slot];
        end
      end
    end
  end

  // Follow each grant to its return cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_first_valid_q  <= '0;
      tag_second_valid_q <= '0;
    end else begin
      tag_first_valid_q  <= queue_pop;
      tag_second_valid_q <= tag_first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tag_first_q  <= queue_head;
    tag_second_q <= tag_first_q;
  end

  // Decode each return to its entry and read, bit (entry, read) of the item table
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int req = 0; req < REQS; req++) begin
        for (int port = 0; port < PORTS; port++) begin
          returned_port[(entry*REQS+req)*PORTS+port] =
              tag_second_valid_q[port] && (tag_second_q[port].entry == PTR_W'(entry)) &&
              (tag_second_q[port].req == REQ_W'(req));
        end
        returned[entry*REQS+req] = (returned_port[(entry*REQS+req)*PORTS+:PORTS] != '0);
      end
    end
  end

  // Track items and the reads each still waits for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= ENTRIES'(1);
      tail_q <= ENTRIES'(1);
      count_q <= '0;
      outstanding_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (push && tail_q[entry]) begin
          outstanding_q[entry] <= in_req_valid;
        end else begin
          outstanding_q[entry] <= outstanding_q[entry] & ~returned[entry*REQS+:REQS];
        end
      end
      if (push) begin
        tail_q <= next_ptr(tail_q);
      end
      if (pop) begin
        head_q <= next_ptr(head_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Store item fields and returned words
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (push && tail_q[entry]) begin
        meta_q[entry] <= in_meta;
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int req = 0; req < REQS; req++) begin
        for (int port = 0; port < PORTS; port++) begin
          if (returned_port[(entry*REQS+req)*PORTS+port]) begin
            data_q[entry][req] <= port_resp_data[port];
          end
        end
      end
    end
  end

endmodule
