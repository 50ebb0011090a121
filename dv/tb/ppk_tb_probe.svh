// Store grant probe

  // PPK_TB_LIT_GRANT names the literal store's exported grant bits, packed as
  // [bank][lane]. Without it the grant share of a bank cannot be measured, and a test
  // that asks for it fails.
`ifdef PPK_TB_LIT_GRANT
  localparam bit PROBE_PRESENT = 1;
`else
  localparam bit PROBE_PRESENT = 0;
`endif

  int              probe_bank = -1;
  longint unsigned probe_grants [LANES];
  longint unsigned probe_cycles;

`ifdef PPK_TB_LIT_GRANT
  always @(posedge clk)
    if (probe_bank >= 0) begin
      probe_cycles <= probe_cycles + 1;
      for (int lane = 0; lane < LANES; lane++)
        if (`PPK_TB_LIT_GRANT[probe_bank][lane]) probe_grants[lane] <= probe_grants[lane] + 1;
    end
`endif

  // Count the grants of one bank from now on; a negative bank counts none
  task automatic probe_clear(input int bank);
    @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) probe_grants[lane] = 0;
    probe_cycles = 0;
    probe_bank = bank;
  endtask

  task automatic probe_stop();
    probe_bank = -1;
  endtask
