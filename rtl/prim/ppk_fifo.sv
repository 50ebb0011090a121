// Synchronous FIFO

module ppk_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               in_valid,
  output logic               in_ready,
  input  logic [WIDTH-1:0]   in_data,
  output logic               out_valid,
  input  logic               out_ready,
  output logic [WIDTH-1:0]   out_data,
  output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0]   store_q [DEPTH];
  logic [PTR_W-1:0]   read_ptr_q;
  logic [PTR_W-1:0]   write_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign in_ready = (count_q != COUNT_W'(DEPTH));
  assign out_valid = (count_q != '0);
  assign count = count_q;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Guard the read where the depth leaves pointer values unused
  // The pointer wraps at the last entry, so the guard never changes the data.
  if (DEPTH == 2**PTR_W) begin : g_read
    assign out_data = store_q[read_ptr_q];
  end else begin : g_guarded_read
    assign out_data = (read_ptr_q < PTR_W'(DEPTH)) ? store_q[read_ptr_q] : '0;
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Store data, not reset
  always_ff @(posedge clk) begin
    if (push) begin
      store_q[write_ptr_q] <= in_data;
    end
  end

endmodule
