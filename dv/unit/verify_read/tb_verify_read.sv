// Read step unit testbench

module tb_verify_read;
  import ppk_pkg::*;

  localparam int unsigned BENCHES = 3;

  logic                      clk;
  logic        [BENCHES-1:0] bench_clk;
  logic        [BENCHES-1:0] start;
  logic        [BENCHES-1:0] done;
  int unsigned               passed  [BENCHES];
  int unsigned               failed  [BENCHES];
  int unsigned               seed;
  int unsigned               total_passed;
  int unsigned               total_failed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Clock only the bench that runs, so that the others cost no simulation time
  // The enables change while the clock is low, so the gated clocks have no glitch.
  assign bench_clk = {BENCHES{clk}} & start & ~done;

  tb_verify_read_bench #(
      .NAME   ("index"),
      .PORTS  (8),
      .REQS   (8),
      .ENTRIES(8),
      .ADDR_W (LIT_ADDR_W),
      .FANOUT (1'b0)
  ) u_index (
      .clk   (bench_clk[0]),
      .start (start[0]),
      .seed  (seed),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_verify_read_bench #(
      .NAME   ("word"),
      .PORTS  (4),
      .REQS   (4),
      .ENTRIES(8),
      .ADDR_W (LIT_ADDR_W),
      .FANOUT (1'b0)
  ) u_word (
      .clk   (bench_clk[1]),
      .start (start[1]),
      .seed  (seed),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  tb_verify_read_bench #(
      .NAME   ("fanout"),
      .PORTS  (6),
      .REQS   (6),
      .ENTRIES(6),
      .ADDR_W (RULE_ADDR_W),
      .FANOUT (1'b1)
  ) u_fanout (
      .clk   (bench_clk[2]),
      .start (start[2]),
      .seed  (seed),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  // Run the three step sizes one after another
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("read step unit: seed %0d", seed);
    start = '0;
    for (int bench = 0; bench < BENCHES; bench++) begin
      start[bench] = 1'b1;
      wait (done[bench]);
    end
    total_passed = 0;
    total_failed = 0;
    for (int bench = 0; bench < BENCHES; bench++) begin
      total_passed += passed[bench];
      total_failed += failed[bench];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
