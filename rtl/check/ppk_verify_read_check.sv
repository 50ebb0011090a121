// Verifier read step pointer checker

module ppk_verify_read_check #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic [ENTRIES-1:0] head,
    input logic [ENTRIES-1:0] tail,
    input logic [COUNT_W-1:0] count
);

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

endmodule
