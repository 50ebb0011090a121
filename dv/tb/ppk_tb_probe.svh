// Store grant probe

  // PPK_TB_LIT_GRANT names the literal store's exported grant bits, packed as
  // [bank][lane]. Without it the grant share of a bank cannot be measured, and a test
  // that asks for it fails.
`ifdef PPK_TB_LIT_GRANT
  localparam bit PROBE_PRESENT = 1;
`else
  localparam bit PROBE_PRESENT = 0;
`endif

  // PPK_TB_LIT_STORE names the store instance. Its ports give the load writes that take
  // the probed bank and the rows of the word and index reads granted there.
`ifdef PPK_TB_LIT_STORE
  localparam bit PROBE_STORE_PRESENT = 1;
`else
  localparam bit PROBE_STORE_PRESENT = 0;
`endif

  int              probe_bank = -1;
  longint unsigned probe_grants [LANES];
  longint unsigned probe_cycles;
  longint unsigned probe_shared;
  longint unsigned probe_rows_split;
  localparam int   PROBE_WORDS = 8;
  int              probe_word [LANES][PROBE_WORDS];
  int              probe_word_reads [LANES][PROBE_WORDS];
  int              probe_words [LANES];
  longint unsigned probe_lit_writes;
  longint unsigned probe_rule_writes;

`ifdef PPK_TB_LIT_GRANT
  // Copy the grant bits to a flat local net, because Icarus takes no variable index into
  // a hierarchical name or the outer dimension of a packed array
  logic [STORE_BANKS*LANES-1:0] probe_grant_bits;
  assign probe_grant_bits = `PPK_TB_LIT_GRANT;

  always @(posedge clk)
    if (probe_bank >= 0) begin
      probe_cycles <= probe_cycles + 1;
      for (int lane = 0; lane < LANES; lane++)
        if (probe_grant_bits[probe_bank*LANES+lane]) probe_grants[lane] <= probe_grants[lane] + 1;
      if ($countones(probe_grant_bits[probe_bank*LANES+:LANES]) > 1) probe_shared <= probe_shared + 1;
    end
`endif

`ifdef PPK_TB_LIT_STORE
  // Four word ports, then eight index ports per lane
  localparam int PROBE_LANE_PORTS = 12;
  localparam int PROBE_PORTS = LANES * PROBE_LANE_PORTS;
  localparam int PROBE_ADDR_W = LIT_ADDR_W;

  logic [STORE_BANKS-1:0]                   probe_lit_write_bits;
  logic [STORE_BANKS-1:0]                   probe_rule_write_bits;
  logic [PROBE_PORTS-1:0]                   probe_port_grant;
  logic [PROBE_PORTS*PROBE_ADDR_W-1:0]      probe_port_addr;
  assign probe_lit_write_bits  = `PPK_TB_LIT_STORE.lit_bank_write;
  assign probe_rule_write_bits = `PPK_TB_LIT_STORE.rule_bank_write;
  assign probe_port_grant      = `PPK_TB_LIT_STORE.lit_req_grant;
  assign probe_port_addr       = `PPK_TB_LIT_STORE.lit_req_addr;

  // Count the load writes at the probed bank, each lane's words read there and the
  // cycles in which it grants reads of two rows, and print the first few of those
  always @(posedge clk)
    if (probe_bank >= 0) begin
      int count;
      int row_low;
      int row_high;
      string line;
      logic [PROBE_ADDR_W-1:0] address;
      if (probe_lit_write_bits[probe_bank]) probe_lit_writes <= probe_lit_writes + 1;
      if (probe_rule_write_bits[probe_bank]) probe_rule_writes <= probe_rule_writes + 1;
      count = 0;
      row_low = 1 << PROBE_ADDR_W;
      row_high = -1;
      line = "";
      for (int port = 0; port < PROBE_PORTS; port++) begin
        address = probe_port_addr[port*PROBE_ADDR_W+:PROBE_ADDR_W];
        if (probe_port_grant[port] && int'(address % STORE_BANKS) == probe_bank) begin
          count++;
          probe_note_word(port / PROBE_LANE_PORTS, int'(address));
          if (int'(address / STORE_BANKS) < row_low) row_low = int'(address / STORE_BANKS);
          if (int'(address / STORE_BANKS) > row_high) row_high = int'(address / STORE_BANKS);
          line = {line, $sformatf(" lane %0d port %0d word %0d", port / PROBE_LANE_PORTS, port % PROBE_LANE_PORTS,
                                  address)};
        end
      end
      if (count > 1 && row_low != row_high) begin
        if (probe_rows_split < 4)
          $display("[%0d] probe: bank %0d grants reads of two rows in one cycle:%s", tb_cycle, probe_bank, line);
        probe_rows_split <= probe_rows_split + 1;
      end
    end
`endif

  // Count a granted read of a lane by its word; words past the list are counted together
  // on the last entry
  function automatic void probe_note_word(input int lane, input int word);
    for (int k = 0; k < probe_words[lane]; k++)
      if (probe_word[lane][k] == word) begin
        probe_word_reads[lane][k]++;
        return;
      end
    if (probe_words[lane] == PROBE_WORDS) begin
      probe_word[lane][PROBE_WORDS-1] = -1;
      probe_word_reads[lane][PROBE_WORDS-1]++;
      return;
    end
    probe_word[lane][probe_words[lane]] = word;
    probe_word_reads[lane][probe_words[lane]] = 1;
    probe_words[lane]++;
  endfunction

  // Count the grants of one bank from now on; a negative bank counts none
  task automatic probe_clear(input int bank);
    @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) probe_grants[lane] = 0;
    probe_cycles = 0;
    probe_shared = 0;
    probe_rows_split = 0;
    for (int lane = 0; lane < LANES; lane++) probe_words[lane] = 0;
    probe_lit_writes = 0;
    probe_rule_writes = 0;
    probe_bank = bank;
  endtask

  task automatic probe_stop();
    probe_bank = -1;
  endtask
