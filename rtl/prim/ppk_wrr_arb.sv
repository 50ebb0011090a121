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
  logic [WEIGHT_W-1:0]        used_next;
  logic                       holding;
  logic                       take;
  logic                       run_done;
  logic                       rr_advance;

  // Stay on the holder while it requests
  assign holding = ((hold_q & request) != '0);
  assign grant = holding ? hold_q : rr_grant;
  assign take = advance && (grant != '0);

  always_comb begin
    limit = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        limit = (weight[index] == '0) ? WEIGHT_W'(1) : weight[index];
      end
    end
  end

  // Count the grant in the holder's run, or start a new run at one. The pointer moves past
  // every new winner, so a holder that stops requesting hands over in round-robin order. The
  // end is found from the count before the grant, so a full count cannot wrap past it.
  assign used_next = holding ? (used_q + 1'b1) : WEIGHT_W'(1);
  assign run_done = holding ? (used_q >= (limit - 1'b1)) : (limit == WEIGHT_W'(1));
  assign rr_advance = take && !holding;

  ppk_rr_arb #(
    .N(N)
  ) u_rr (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(rr_advance),
    .grant  (rr_grant)
  );

  // Keep the run through cycles without a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      used_q <= '0;
    end else if (take) begin
      if (run_done) begin
        hold_q <= '0;
        used_q <= '0;
      end else begin
        hold_q <= grant;
        used_q <= used_next;
      end
    end
  end

endmodule
