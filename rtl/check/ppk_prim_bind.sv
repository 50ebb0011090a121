// Checker bindings for the primitives

bind ppk_fifo ppk_fifo_check #(
  .DEPTH  (DEPTH),
  .COUNT_W(COUNT_W)
) u_fifo_check (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .count    (count)
);

bind ppk_skid ppk_handshake_check #(
  .WIDTH(WIDTH)
) u_out_check (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(out_valid),
  .ready(out_ready),
  .data (out_data)
);
