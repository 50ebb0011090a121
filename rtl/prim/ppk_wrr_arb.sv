// Weighted round-robin arbiter

module ppk_wrr_arb #(
  parameter int unsigned N = 16,
  parameter int unsigned WEIGHT_W = 8
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic [N-1:0]               request,
  input  logic [N-1:0][WEIGHT_W-1:0] weight,
  input  logic                       advance,
  output logic [N-1:0]               grant
);

  logic [N-1:0]               rr_grant;
  logic [N-1:0]               hold_q;
  logic [WEIGHT_W-1:0]        used_q;
  logic [WEIGHT_W-1:0]        limit;
  logic                       holding;
  logic                       rr_advance;

  // Stay on the current winner until its weight is used
  assign holding = ((hold_q & request) != '0);
  assign grant = holding ? hold_q : rr_grant;

  always_comb begin
    limit = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        limit = (weight[index] == '0) ? WEIGHT_W'(1) : weight[index];
      end
    end
  end

  assign rr_advance = advance && (grant != '0) && ((used_q + 1'b1) >= limit);

  ppk_rr_arb #(
    .N(N)
  ) u_rr (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(rr_advance),
    .grant  (rr_grant)
  );

  // Count grants of the held requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      used_q <= '0;
    end else if (advance && (grant != '0)) begin
      if (rr_advance) begin
        hold_q <= '0;
        used_q <= '0;
      end else begin
        hold_q <= grant;
        used_q <= used_q + 1'b1;
      end
    end else if (!holding) begin
      hold_q <= '0;
      used_q <= '0;
    end
  end

endmodule
