// Store crossbar unit testbench

module tb_ppk_store;

  // Stop a run that hangs, far past the longest case
  localparam longint unsigned TIME_LIMIT = 64'd10_000_000;

  logic        literal_done;
  logic        rule_done;
  int unsigned literal_passed;
  int unsigned literal_failed;
  int unsigned rule_passed;
  int unsigned rule_failed;
  int unsigned seed;

  tb_ppk_store_bench #(
      .NAME      ("literal"),
      .LANE_PORTS(12),
      .BANK_DEPTH(64),
      .ADDR_W    (12),
      .LATE_PORT (4)
  ) u_literal (
      .done  (literal_done),
      .passed(literal_passed),
      .failed(literal_failed)
  );

  tb_ppk_store_bench #(
      .NAME      ("rule"),
      .LANE_PORTS(6),
      .BANK_DEPTH(256),
      .ADDR_W    (14),
      .LATE_PORT (3)
  ) u_rule (
      .done  (rule_done),
      .passed(rule_passed),
      .failed(rule_failed)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("store unit: seed %0d", seed);
    void'($urandom(seed));
  end

  // Report both stores once they are done
  initial begin
    wait (literal_done && rule_done);
    $display("%0d passed, %0d failed", literal_passed + rule_passed, literal_failed + rule_failed);
    $finish;
  end

  initial begin
    #(TIME_LIMIT);
    $display("FAIL: store unit stopped at its time limit");
    $finish;
  end

endmodule
