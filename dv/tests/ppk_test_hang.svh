// One-byte literal runs

  task automatic test_hang();
    ppk_ruleset rs;
    int job;
    tb_cycle_limit = 400000;
    tb_memory_stress();
    tb_init(2, 4);
    rs = new(32'h4A46_0001);
    tb_rule1(rs, 1, LIT_EXACT, "q");
    tb_load(0, rs);

    // Run 'q' from each of the first nine positions of a flow started at offset 1000
    for (int first = 0; first < 9; first++) begin
      tb_note($sformatf("'q' from byte %0d of a 64-byte job at offset 1000", first));
      tb_random_payload(64, "abcdefgh");
      for (int i = first; i < 64; i++) tb_payload[i] = "q";
      tb_submit(first % 2, 32'(700 + first), 0, tb_slot_epoch[0], 1, 32'd1000, 64, job);
      tb_drain(30000, "one-byte run jobs");
    end

    // Run it again on a flow started at offset 0 and continued
    tb_note("'q' runs across two jobs of a flow");
    for (int i = 0; i < 4; i++) begin
      tb_set_payload({"abcq", {60{"q"}}});
      submit_next(i % 2, 720 + i % 2, 0, i < 2, 64);
    end
    tb_drain(60000, "continued one-byte run jobs");
  endtask
