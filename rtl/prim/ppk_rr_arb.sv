// Round-robin arbiter

module ppk_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic [N-1:0] request,
  input  logic         advance,
  output logic [N-1:0] grant
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_request = request & mask_q;

  // Lowest requester at or above the pointer, else lowest overall
  always_comb begin
    masked_grant = masked_request & (~masked_request + 1'b1);
    plain_grant = request & (~request + 1'b1);
    grant = (masked_request != '0) ? masked_grant : plain_grant;
  end

  // Move the pointer past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && (grant != '0)) begin
      mask_q <= ~((grant - 1'b1) | grant);
    end
  end

endmodule
