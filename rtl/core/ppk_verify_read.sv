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

    // Items with up to REQS word reads, read r on port r mod PORTS
    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic [META_W-1:0]             in_meta,
    input  logic [  REQS-1:0]             in_req_valid,
    input  logic [  REQS-1:0][ADDR_W-1:0] in_req_addr,

    // Store ports
    output logic [PORTS-1:0]             port_req_valid,
    output logic [PORTS-1:0][ADDR_W-1:0] port_req_addr,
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
  localparam int unsigned RETURN_DELAY = 2;

  logic [ META_W-1:0]             meta_q             [ENTRIES];
  logic [   REQS-1:0][ADDR_W-1:0] addr_q             [ENTRIES];
  logic [   REQS-1:0][WORD_W-1:0] data_q             [ENTRIES];
  logic [ENTRIES-1:0][  REQS-1:0] pending_q;
  logic [ENTRIES-1:0]             issued_q;
  logic [ENTRIES-1:0][       1:0] wait_q;
  logic [  PTR_W-1:0]             head_q;
  logic [  PTR_W-1:0]             tail_q;
  logic [  PTR_W-1:0]             issue_q;
  logic [COUNT_W-1:0]             count_q;
  logic [COUNT_W-1:0]             unissued_q;
  logic [  PORTS-1:0]             tag_first_valid_q;
  logic [  PORTS-1:0][ PTR_W-1:0] tag_first_entry_q;
  logic [  PORTS-1:0][ REQ_W-1:0] tag_first_req_q;
  logic [  PORTS-1:0]             tag_second_valid_q;
  logic [  PORTS-1:0][ PTR_W-1:0] tag_second_entry_q;
  logic [  PORTS-1:0][ REQ_W-1:0] tag_second_req_q;

  logic                           push;
  logic                           pop;
  logic                           issue_valid;
  logic [   REQS-1:0]             issue_pending;
  logic [   REQS-1:0]             granted;
  logic [   REQS-1:0]             remaining;
  logic                           issue_done;
  logic                           issue_granted;
  logic [  PORTS-1:0][ REQ_W-1:0] port_req_index;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(ENTRIES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready = (count_q != COUNT_W'(ENTRIES));
  assign push = in_valid && in_ready;
  assign out_valid = (count_q != '0) && issued_q[head_q] && (wait_q[head_q] == '0);
  assign pop = out_valid && out_ready;
  assign out_meta = meta_q[head_q];
  assign out_data = data_q[head_q];
  assign idle = (count_q == '0);

  // Present the oldest unissued item, one read per port
  assign issue_valid = (unissued_q != '0);
  assign issue_pending = issue_valid ? pending_q[issue_q] : '0;

  always_comb begin
    port_req_valid = '0;
    port_req_addr  = '0;
    port_req_index = '0;
    for (int port = 0; port < PORTS; port++) begin
      for (int req = REQS - 1; req >= 0; req--) begin
        if (((req % PORTS) == port) && issue_pending[req]) begin
          port_req_valid[port] = 1'b1;
          port_req_addr[port]  = addr_q[issue_q][req];
          port_req_index[port] = REQ_W'(req);
        end
      end
    end
  end

  always_comb begin
    granted = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (port_req_valid[port] && port_req_grant[port]) begin
        granted[port_req_index[port]] = 1'b1;
      end
    end
  end

  assign remaining = issue_pending & ~granted;
  assign issue_done = issue_valid && (remaining == '0);
  assign issue_granted = (granted != '0);

  // Track pointers and item state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      issue_q <= '0;
      count_q <= '0;
      unissued_q <= '0;
      pending_q <= '0;
      issued_q <= '0;
      wait_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (wait_q[entry] != '0) begin
          wait_q[entry] <= wait_q[entry] - 1'b1;
        end
      end
      if (issue_valid) begin
        pending_q[issue_q] <= remaining;
      end
      if (issue_done) begin
        issued_q[issue_q] <= 1'b1;
        issue_q <= next_ptr(issue_q);
        if (issue_granted) begin
          wait_q[issue_q] <= 2'(RETURN_DELAY);
        end
      end
      if (push) begin
        pending_q[tail_q] <= in_req_valid;
        issued_q[tail_q] <= 1'b0;
        tail_q <= next_ptr(tail_q);
      end
      if (pop) begin
        head_q <= next_ptr(head_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (push != issue_done) begin
        unissued_q <= push ? unissued_q + 1'b1 : unissued_q - 1'b1;
      end
    end
  end

  // Follow each grant to its return cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_first_valid_q  <= '0;
      tag_second_valid_q <= '0;
    end else begin
      tag_first_valid_q  <= port_req_valid & port_req_grant;
      tag_second_valid_q <= tag_first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      tag_first_entry_q[port] <= issue_q;
    end
    tag_first_req_q <= port_req_index;
    tag_second_entry_q <= tag_first_entry_q;
    tag_second_req_q <= tag_first_req_q;
  end

  // Store item fields and returned words
  always_ff @(posedge clk) begin
    if (push) begin
      meta_q[tail_q] <= in_meta;
      addr_q[tail_q] <= in_req_addr;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (tag_second_valid_q[port]) begin
        data_q[tag_second_entry_q[port]][tag_second_req_q[port]] <= port_resp_data[port];
      end
    end
  end

endmodule
