// Verifier read step checker

module ppk_verify_read_check
  import ppk_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned PORTS = 1,
    parameter int unsigned REQS = 1,
    parameter int unsigned META_W = 8,
    parameter int unsigned COUNT_W = $clog2(ENTRIES + 1),
    parameter int unsigned PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    parameter int unsigned REQ_W = (REQS > 1) ? $clog2(REQS) : 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               push,
    input logic                               pop,
    input logic [ENTRIES-1:0]                 head,
    input logic [ENTRIES-1:0]                 tail,
    input logic [COUNT_W-1:0]                 count,
    input logic [META_W-1:0]                  in_meta,
    input logic [   REQS-1:0]                 in_req_valid,
    input logic [   REQS-1:0][STORE_BANKS-1:0] in_req_bank,
    input logic [META_W-1:0]                  out_meta,
    input logic [  PORTS-1:0]                 port_busy,
    input logic [  PORTS-1:0]                 port_full,
    input logic [  PORTS-1:0][STORE_BANK_W-1:0] port_bank,
    input logic [  PORTS-1:0][           1:0] read_ptr,
    input logic [  PORTS-1:0][           1:0] write_ptr,
    input logic [  PORTS-1:0]                 port_grant,
    input logic [  PORTS-1:0]                 return_valid,
    input logic [  PORTS-1:0][    PTR_W-1:0]  return_entry,
    input logic [  PORTS-1:0][    REQ_W-1:0]  return_req
);

  localparam int unsigned PORT_DEPTH = 2;

  logic [ENTRIES-1:0][REQS-1:0] pending_q;
  logic [ META_W-1:0]           meta_q          [ENTRIES];
  logic [  PTR_W-1:0]           oldest_q;
  logic [  PTR_W-1:0]           newest_q;
  logic                         return_unknown;
  logic                         return_twice;
  logic                         early_pop;
  logic                         shared_bank;
  logic                         same_item_bank;
  logic [  PORTS-1:0][     1:0] level;

  function automatic int unsigned place(input logic [ENTRIES-1:0] pointer);
    int unsigned result;
    result = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (pointer[entry]) begin
        result = entry;
      end
    end
    return result;
  endfunction

  function automatic logic [PTR_W-1:0] step(input logic [PTR_W-1:0] index);
    return (index == PTR_W'(ENTRIES - 1)) ? '0 : index + 1'b1;
  endfunction

  // Keep each pointer on exactly one entry
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(head) && $onehot(tail))
  else $error("read step pointer not on exactly one entry");

  // Wrap from the last entry to the first, and step by one place otherwise
  assert property (@(posedge clk) disable iff (!rst_n) (push && tail[ENTRIES-1]) |=> tail[0])
  else $error("read step tail did not wrap to entry 0");

  assert property (@(posedge clk) disable iff (!rst_n) (pop && head[ENTRIES-1]) |=> head[0])
  else $error("read step head did not wrap to entry 0");

  assert property (@(posedge clk) disable iff (!rst_n)
    (push && !tail[ENTRIES-1]) |=> (tail == ($past(tail) << 1)))
  else $error("read step tail did not step by one entry");

  assert property (@(posedge clk) disable iff (!rst_n)
    (pop && !head[ENTRIES-1]) |=> (head == ($past(head) << 1)))
  else $error("read step head did not step by one entry");

  assert property (@(posedge clk) disable iff (!rst_n) !push |=> $stable(tail))
  else $error("read step tail moved without a push");

  assert property (@(posedge clk) disable iff (!rst_n) !pop |=> $stable(head))
  else $error("read step head moved without a pop");

  // Hold exactly the items between the pointers
  assert property (@(posedge clk) disable iff (!rst_n)
    (count <= COUNT_W'(ENTRIES)) &&
    ((place(head) + count == place(tail)) || (place(head) + count == place(tail) + ENTRIES)))
  else $error("read step count disagrees with its pointers");

  // Keep the reads that have yet to return, and the items in the order they came
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      oldest_q  <= '0;
      newest_q  <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (return_valid[port]) begin
          pending_q[return_entry[port]][return_req[port]] <= 1'b0;
        end
      end
      if (push) begin
        pending_q[newest_q] <= in_req_valid;
        newest_q <= step(newest_q);
      end
      if (pop) begin
        oldest_q <= step(oldest_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      meta_q[newest_q] <= in_meta;
    end
  end

  // Find returns of reads that were never issued or that came back already
  always_comb begin
    return_unknown = 1'b0;
    return_twice = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (return_valid[port] && !pending_q[return_entry[port]][return_req[port]]) begin
        return_unknown = 1'b1;
      end
      for (int other = 0; other < port; other++) begin
        if (return_valid[port] && return_valid[other] &&
            (return_entry[port] == return_entry[other]) && (return_req[port] == return_req[other])) begin
          return_twice = 1'b1;
        end
      end
    end
    early_pop = pop && (pending_q[oldest_q] != '0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !return_unknown)
  else $error("read step return for a read not in flight");

  assert property (@(posedge clk) disable iff (!rst_n) !return_twice)
  else $error("read step read returned on two ports at once");

  assert property (@(posedge clk) disable iff (!rst_n) !early_pop)
  else $error("read step item left before all its reads returned");

  // Let items leave in the order they came
  // The fields are compared with unknown bits matching, because a one-byte or approximate
  // item carries history bytes that were never loaded.
  assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> (head == (ENTRIES'(1) << oldest_q)) && (out_meta === meta_q[oldest_q]))
  else $error("read step item left out of order");

  // Bind no two ports to one bank, and hold at most two reads a port
  always_comb begin
    shared_bank = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      level[port] = write_ptr[port] - read_ptr[port];
      for (int other = 0; other < port; other++) begin
        if (port_busy[port] && port_busy[other] && (port_bank[port] == port_bank[other])) begin
          shared_bank = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !shared_bank)
  else $error("read step bound two ports to one bank");

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) level[port] <= 2'(PORT_DEPTH))
    else $error("read step port %0d holds more than two reads", port);

    // Keep the busy and full flops equal to the pointers' level
    assert property (@(posedge clk) disable iff (!rst_n)
      (port_busy[port] == (level[port] != 2'd0)) && (port_full[port] == (level[port] == 2'(PORT_DEPTH))))
    else $error("read step port %0d busy or full flag disagrees with its pointers", port);

    // Keep the bank while the port holds a read that is not leaving
    assert property (@(posedge clk) disable iff (!rst_n)
      (port_busy[port] && !((level[port] == 2'd1) && port_grant[port])) |=> $stable(port_bank[port]))
    else $error("read step port %0d changed bank while it held reads", port);
  end

  // Allow two reads of one item at one bank only for images past the ruleset limits
  always_comb begin
    same_item_bank = 1'b0;
    for (int req = 0; req < REQS; req++) begin
      for (int other = 0; other < req; other++) begin
        if (in_req_valid[req] && in_req_valid[other] &&
            ((in_req_bank[req] & in_req_bank[other]) != '0)) begin
          same_item_bank = 1'b1;
        end
      end
    end
  end

`ifndef PPK_IMAGE_OUTSIDE_LIMITS
  assert property (@(posedge clk) disable iff (!rst_n) !(push && same_item_bank))
  else $error("read step item with two reads at one bank");
`endif

endmodule
