// Approximate matcher unit testbench

module tb_approx;
  import ppk_pkg::*;

  localparam int unsigned BASE = 5000;
  localparam int unsigned MAX_TEXT = 4096;
  localparam int unsigned MAX_HITS = 65536;

  logic                                 clk;
  logic                                 rst_n;

  logic                                 table_wr_valid;
  ppk_table_wr_t                        table_wr;
  logic                                 active_bank;
  logic                                 in_valid;
  logic                                 in_ready;
  logic           [     TAG_W-1:0]      in_tag;
  logic           [    SLOT_W-1:0]      in_slot;
  logic           [     POS_W-1:0]      in_pos;
  logic           [LANE_BYTES-1:0]      in_byte_valid;
  logic           [LANE_BYTES-1:0][7:0] in_bytes;
  logic           [LANE_BYTES-1:0][7:0] in_folded;
  logic                                 in_restart;
  logic                                 in_replay;
  logic                                 cand_valid;
  logic                                 cand_ready;
  ppk_cand_t                            cand;
  ppk_watermark_t                       watermark;
  logic           [           1:0]      bank_busy;
  logic           [1:0][          5:0]  replay_bytes;
  logic                                 replay_valid;
  logic                                 replay_ready;
  ppk_approx_replay_t                   replay_beat;
  logic                                 replay_live;
  logic                                 replay_release;
  logic           [     TAG_W-1:0]      replay_release_tag;
  int unsigned                          releases;
  int unsigned                          release_first;
  int                                   stale_tag;

  ppk_approx u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_wr_valid   (table_wr_valid),
      .table_wr         (table_wr),
      .active_bank      (active_bank),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_tag           (in_tag),
      .in_slot          (in_slot),
      .in_pos           (in_pos),
      .in_byte_valid    (in_byte_valid),
      .in_bytes         (in_bytes),
      .in_folded        (in_folded),
      .in_restart       (in_restart),
      .in_replay        (in_replay),
      .approx_cand_valid(cand_valid),
      .approx_cand_ready(cand_ready),
      .approx_cand      (cand),
      .approx_watermark (watermark),
      .bank_busy        (bank_busy),
      .replay_bytes     (replay_bytes),
      .replay_valid     (replay_valid),
      .replay_ready     (replay_ready),
      .replay_beat      (replay_beat),
      .replay_live      (replay_live),
      .replay_release   (replay_release),
      .replay_release_tag(replay_release_tag)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Patterns, text and the brute-force answer
  int unsigned       lit_count;
  int unsigned       lit_len        [APPROX_LITS];
  logic              lit_nocase     [APPROX_LITS];
  logic        [7:0] lit_bytes      [APPROX_LITS] [APPROX_MAX_LEN];
  logic        [7:0] text           [   MAX_TEXT];
  logic        [7:0] text_folded    [   MAX_TEXT];
  logic              text_replay    [   MAX_TEXT];
  int unsigned       text_start     [   MAX_TEXT];
  int unsigned       text_len;
  ppk_cand_t         expected       [   MAX_HITS];
  int unsigned       expected_count;
  ppk_cand_t         received       [   MAX_HITS];
  int unsigned       received_total;
  int unsigned       received_first;
  int unsigned       received_count;
  int                backpressure;
  int unsigned       passed;
  int unsigned       failed;
  int unsigned       seed;
  int unsigned       fanout_base;
  logic              feed_done;
  logic              busy_seen;
  int unsigned       refill_cycle;
  int unsigned       cycle;
  logic        [POS_W-1:0] text_base;

  // Stop a run that hangs on a beat or replay the matcher never takes; a whole run is about
  // 4,000 cycles
  localparam int WATCHDOG_CYCLES = 200000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL  watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("  lane beat valid %b ready %b restart %b tag %0d pos %0d", in_valid, in_ready,
             in_restart, in_tag, in_pos);
    $display("  replay beat valid %b ready %b tag %0d first %b last %b, spare set full %b tag %0d",
             replay_valid, replay_ready, replay_beat.tag, replay_beat.first, replay_beat.last,
             u_dut.spare_full_q, u_dut.spare_tag_q);
    $display("  %0d hits received of %0d, watermark %0d", received_total - received_first,
             expected_count, watermark.pos);
    $display("0 passed, 1 failed");
    $finish;
  end

  function automatic logic [7:0] fold(input logic [7:0] value);
    return ((value >= 8'h41) && (value <= 8'h5A)) ? value + 8'h20 : value;
  endfunction

  // Edit distance at most one between text[start..end] and literal lit. Keep the function
  // static, read the folded copy of the text and stop at the second edit, because Icarus
  // otherwise spends half of this test here.
  function logic within_one(input int lit, input int start, input int last);
    int         length;
    int         pattern_length;
    int         text_index;
    int         pattern_index;
    int         edits;
    logic [7:0] value;
    length = last - start + 1;
    pattern_length = lit_len[lit];
    if ((length < pattern_length - 1) || (length > pattern_length + 1)) begin
      return 1'b0;
    end
    if (length == pattern_length) begin
      edits = 0;
      for (int index = 0; (index < length) && (edits <= 1); index++) begin
        value = lit_nocase[lit] ? text_folded[start+index] : text[start+index];
        if (value != lit_bytes[lit][index]) begin
          edits++;
        end
      end
      return edits <= 1;
    end
    text_index = 0;
    pattern_index = 0;
    edits = 0;
    while ((text_index < length) && (pattern_index < pattern_length) && (edits <= 1)) begin
      value = lit_nocase[lit] ? text_folded[start+text_index] : text[start+text_index];
      if (value == lit_bytes[lit][pattern_index]) begin
        text_index++;
        pattern_index++;
      end else begin
        edits++;
        if (length > pattern_length) begin
          text_index++;
        end else begin
          pattern_index++;
        end
      end
    end
    edits += (length - text_index) + (pattern_length - pattern_index);
    return edits <= 1;
  endfunction

  task automatic write_table(input int bank, input int lit, input logic last);
    logic [WORD_W-1:0] word;
    word = '0;
    for (int index = 0; index < lit_len[lit]; index++) begin
      word[8*index+:8] = lit_bytes[lit][index];
    end
    table_wr_valid <= 1'b1;
    table_wr.bank <= 1'(bank);
    table_wr.table_id <= TABLE_APPROX;
    table_wr.addr <= 8'(2 * lit);
    table_wr.data <= word;
    table_wr.last <= 1'b0;
    @(posedge clk);
    word = '0;
    word[5:0] = 6'(lit_len[lit] - 1);
    word[6] = lit_nocase[lit];
    word[31:16] = 16'(fanout_base + 8 * lit);
    word[35:32] = 4'(1 + lit % 8);
    table_wr.addr <= 8'(2 * lit + 1);
    table_wr.data <= word;
    table_wr.last <= last;
    @(posedge clk);
  endtask

  task automatic load_patterns(input int bank);
    for (int lit = 0; lit < lit_count; lit++) begin
      write_table(bank, lit, lit == lit_count - 1);
    end
    table_wr_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Every hit in position order, literals in index order at one position
  task automatic build_expected(input logic [TAG_W-1:0] tag);
    logic      [2:0] mask;
    int              pos;
    ppk_cand_t       hit;
    for (int index = 0; index < text_len; index++) begin
      text_folded[index] = fold(text[index]);
    end

    expected_count = 0;
    for (int index = 0; index < text_len; index++) begin
      if (!text_replay[index]) begin
        for (int lit = 0; lit < lit_count; lit++) begin
          mask = '0;
          for (int delta = -1; delta <= 1; delta++) begin
            pos = index - (lit_len[lit] + delta) + 1;
            if ((pos >= int'(text_start[index])) && within_one(lit, pos, index)) begin
              mask[delta+1] = 1'b1;
            end
          end
          if (mask != '0) begin
            hit = '0;
            hit.tag = tag;
            hit.slot = SLOT_W'(5);
            hit.pos = text_base + POS_W'(index);
            hit.kind = CAND_APPROX;
            hit.fanout_rec = REC_W'(fanout_base + 8 * lit);
            hit.fanout_cnt = FANOUT_CNT_W'(1 + lit % 8);
            hit.lit_len = LIT_LEN_W'(lit_len[lit]);
            hit.len_mask = mask;
            expected[expected_count] = hit;
            expected_count++;
          end
        end
      end
    end
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releases <= 0;
    end else if (replay_release) begin
      releases <= releases + 1;
    end
  end

  // Send the replayed bytes of every restart on the replay port, in beats of one to four
  // bytes, after a replay for stale_tag when it is set, which no lane beat will claim.
  // Keep valid high from one beat to the next and lower it once after the last. Writing it
  // low and high again in one time step loses the high write in Verilator, which keeps the
  // first of two nonblocking writes to one signal in a process that waits on the clock.
  task automatic feed_replays(input logic [TAG_W-1:0] tag);
    int last;
    if (stale_tag >= 0) begin
      send_replay(TAG_W'(stale_tag), 0, 0);
    end
    for (int start = 0; start < text_len; start++) begin
      if ((start == 0) || (text_start[start] == start)) begin
        last = start;
        while ((last < text_len) && text_replay[last] && (text_start[last] == start)) begin
          last++;
        end
        send_replay(tag, start, last - start);
      end
    end
    replay_valid <= 1'b0;
  endtask

  task automatic send_replay(input logic [TAG_W-1:0] tag, input int first, input int length);
    int index;
    int count;
    ppk_approx_replay_t beat;
    logic [LANE_BYTES-1:0] step_valid;
    logic [LANE_BYTES-1:0][7:0] step_bytes;
    logic [LANE_BYTES-1:0][7:0] step_folded;
    index = 0;
    do begin
      count = 1 + ($urandom % LANE_BYTES);
      if (count > length - index) count = length - index;
      // Form the beat from plain arrays first, since Icarus cannot assign an element of a
      // struct field by a loop index
      beat = '0;
      beat.tag = tag;
      beat.bank = active_bank;
      beat.first = (index == 0);
      beat.last = (index + count >= length);
      for (int step = 0; step < LANE_BYTES; step++) begin
        step_valid[step] = step < count;
        step_bytes[step] = (step < count) ? text[first+index+step] : 8'h00;
        step_folded[step] = (step < count) ? fold(text[first+index+step]) : 8'h00;
      end
      beat.byte_valid = step_valid;
      beat.bytes = step_bytes;
      beat.folded = step_folded;
      replay_valid <= 1'b1;
      replay_beat <= beat;

      // Sample the handshake before the edge that takes the beat
      do begin
        @(negedge clk);
      end while (!(replay_valid && replay_ready));
      @(posedge clk);
      index += count;
    end while (index < length);
  endtask

  // Count cycles and collect hits from reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      cand_ready <= 1'b0;
      received_total <= 0;
    end else begin
      cycle <= cycle + 1;
      cand_ready <= ($urandom % 100) >= backpressure;
      if (cand_valid && cand_ready) begin
        received[received_total%MAX_HITS] <= cand;
        received_total <= received_total + 1;
      end
    end
  end

  // Feed the text in beats of one to four bytes, restarts where the start moves
  task automatic run_text(input logic [TAG_W-1:0] tag, input string name);
    int index;
    int count;
    int errors;
    received_first = received_total;
    index = 0;
    fork
      feed_replays(tag);
    join_none
    while (index < text_len) begin
      count = 1 + ($urandom % LANE_BYTES);
      for (int step = 1; step < count; step++) begin
        if ((index + step >= text_len) || (text_start[index+step] != text_start[index]) ||
            (text_replay[index+step] != text_replay[index])) begin
          count = step;
          break;
        end
      end
      in_valid <= 1'b1;
      in_tag <= tag;
      in_slot <= SLOT_W'(5);
      in_pos <= text_base + POS_W'(index);
      in_restart <= (index == 0) || (text_start[index] == index);
      in_replay <= text_replay[index];
      for (int step = 0; step < LANE_BYTES; step++) begin
        in_byte_valid[step] <= step < count;
        in_bytes[step] <= (step < count) ? text[index+step] : 8'h00;
        in_folded[step] <= (step < count) ? fold(text[index+step]) : 8'h00;
      end
      // Sample the handshake before the edge that takes the beat
      do begin
        @(negedge clk);
      end while (!(in_valid && in_ready));
      @(posedge clk);
      index += count;
      if ($urandom % 4 == 0) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    feed_done = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      @(negedge clk);
      received_count = received_total - received_first;
      if ((received_count == expected_count) && !cand_valid &&
          (watermark.pos == {1'b0, text_base} + MARK_W'(text_len))) begin
        break;
      end
    end
    repeat (4) @(negedge clk);
    received_count = received_total - received_first;
    errors = 0;
    for (int hit = 0; hit < expected_count && hit < received_count; hit++) begin
      ppk_cand_t got;
      ppk_cand_t want;
      got  = received[(received_first+hit)%MAX_HITS];
      want = expected[hit];
      if (got != want) begin
        errors++;
        if (errors < 5) begin
          $display("  hit %0d: got pos %0d len %0d mask %b, want pos %0d len %0d mask %b", hit,
                   got.pos, got.lit_len, got.len_mask, want.pos, want.lit_len, want.len_mask);
        end
      end
    end
    if ((errors == 0) && (received_count == expected_count)) begin
      passed++;
      $display("  pass  %s: %0d hits", name, expected_count);
    end else begin
      failed++;
      $display("  FAIL  %s: %0d hits expected, %0d received, %0d differ", name, expected_count,
               received_count, errors);
    end
    if ((watermark.pos == {1'b0, text_base} + MARK_W'(text_len)) && (watermark.tag == tag)) begin
      passed++;
      $display("  pass  %s watermark at the end", name);
    end else begin
      failed++;
      $display("  FAIL  %s watermark %0d, want %0d", name, watermark.pos,
               {1'b0, text_base} + MARK_W'(text_len));
    end
  endtask

  // Replay length of a bank: the longest literal rounded up to four bytes
  task automatic check_replay(input int bank);
    int longest;
    longest = 0;
    for (int lit = 0; lit < lit_count; lit++) begin
      if (lit_len[lit] > longest) longest = lit_len[lit];
    end
    longest = (longest + 3) / 4 * 4;
    if (int'(replay_bytes[bank]) == longest) begin
      passed++;
      $display("  pass  bank %0d replays %0d bytes", bank, longest);
    end else begin
      failed++;
      $display("  FAIL  bank %0d replays %0d bytes, want %0d", bank, replay_bytes[bank], longest);
    end
  endtask

  task automatic set_text(input string value);
    text_len = value.len();
    for (int index = 0; index < text_len; index++) begin
      text[index] = value[index];
      text_replay[index] = 1'b0;
      text_start[index] = 0;
    end
  endtask

  initial begin
    string directed[6];
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    table_wr_valid = 1'b0;
    table_wr = '0;
    active_bank = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_slot = '0;
    in_pos = '0;
    in_byte_valid = '0;
    in_bytes = '0;
    in_folded = '0;
    in_restart = 1'b0;
    in_replay = 1'b0;
    replay_valid = 1'b0;
    replay_beat = '0;
    replay_live = 1'b1;
    stale_tag = -1;
    backpressure = 0;
    fanout_base = 100;
    text_base = POS_W'(BASE);
    feed_done = 1'b0;
    passed = 0;
    failed = 0;
    received_first = 0;
    received_count = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("test: 'abcd' against the deletion, substitution and insertion cases");
    lit_count = 1;
    lit_len[0] = 4;
    lit_nocase[0] = 1'b0;
    lit_bytes[0][0] = "a";
    lit_bytes[0][1] = "b";
    lit_bytes[0][2] = "c";
    lit_bytes[0][3] = "d";
    load_patterns(0);
    check_replay(0);
    directed = '{"acd", "abd", "axcd", "abxd", "aybcd", "abycd"};
    for (int test = 0; test < 6; test++) begin
      set_text({"zz", directed[test], "zz"});
      build_expected(TAG_W'(test));
      run_text(TAG_W'(test), {"'abcd' over 'zz", directed[test], "zz'"});
    end

    $display("test: 64 random patterns against random text, with restarts and replays");
    for (int round = 0; round < 3; round++) begin
      backpressure = 20 * round;
      lit_count = APPROX_LITS;
      for (int lit = 0; lit < lit_count; lit++) begin
        lit_len[lit] = 4 + ($urandom % 29);
        if (lit < 8) begin
          lit_len[lit] = 4 + lit;
        end
        lit_nocase[lit] = ($urandom % 3) == 0;
        for (int index = 0; index < lit_len[lit]; index++) begin
          lit_bytes[lit][index] = (lit < 16) ? 8'h61 + 8'($urandom % 2) : 8'h61 + 8'($urandom % 3);
          if (!lit_nocase[lit] && ($urandom % 4 == 0)) begin
            lit_bytes[lit][index] -= 8'h20;
          end
        end
      end
      load_patterns(round % 2);
      active_bank <= 1'(round % 2);
      check_replay(round % 2);
      text_len = 1500;
      for (int index = 0; index < text_len; index++) begin
        text[index] = 8'h61 + 8'($urandom % 3);
        if ($urandom % 5 == 0) begin
          text[index] -= 8'h20;
        end
        text_start[index] = (index == 0) ? 0 : text_start[index-1];
        if ($urandom % 300 == 0) begin
          text_start[index] = index;
        end
        // Replayed bytes lead a job, as the lane sends them
        text_replay[index] = (index - text_start[index] < 12) && (round == 2);
      end
      build_expected(TAG_W'(9 + round));
      run_text(TAG_W'(9 + round), $sformatf(
               "random round %0d, bank %0d, backpressure %0d", round, round % 2, backpressure));
    end

    $display("test: a literal shorter than four bytes is absent");
    lit_count = 1;
    lit_len[0] = 3;
    lit_nocase[0] = 1'b0;
    lit_bytes[0][0] = "a";
    lit_bytes[0][1] = "b";
    lit_bytes[0][2] = "c";
    load_patterns(0);
    active_bank <= 1'b0;
    set_text("zzabczzabzz");
    expected_count = 0;
    run_text(TAG_W'(2), "three-byte literal gives no hit");

    $display("test: a bank refill right behind queued hits");
    lit_count = 2;
    lit_len[0] = 4;
    lit_nocase[0] = 1'b0;
    lit_bytes[0][0] = "a";
    lit_bytes[0][1] = "b";
    lit_bytes[0][2] = "c";
    lit_bytes[0][3] = "d";
    lit_len[1] = 5;
    lit_nocase[1] = 1'b1;
    lit_bytes[1][0] = "w";
    lit_bytes[1][1] = "x";
    lit_bytes[1][2] = "y";
    lit_bytes[1][3] = "z";
    lit_bytes[1][4] = "q";
    fanout_base = 100;
    load_patterns(0);
    active_bank <= 1'b0;
    set_text("zzabcdzzWXYZQzabxdzzwxzqzzaxcdzzwxyqzzabcd");
    build_expected(TAG_W'(4));
    backpressure = 95;
    busy_seen = 1'b0;
    refill_cycle = 0;
    feed_done = 1'b0;
    fork
      run_text(TAG_W'(4), "hits queued ahead of a refill keep their fanout");
      begin
        // Refill as the lane does, in the cycle after the bank stops being busy
        wait (feed_done);
        @(negedge clk);
        busy_seen = bank_busy[0];
        while (bank_busy[0]) @(negedge clk);
        refill_cycle = cycle;
        @(posedge clk);
        fanout_base = 400;
        load_patterns(0);
      end
    join
    if (busy_seen && (refill_cycle != 0)) begin
      passed++;
      $display("  pass  bank busy while hits were queued, refill at cycle %0d", refill_cycle);
    end else begin
      failed++;
      $display("  FAIL  bank not busy with hits queued");
    end
    backpressure = 0;

    $display("test: a replay whose job sent no byte is dropped at the next job's first beat");
    lit_count = 1;
    lit_len[0] = 4;
    lit_nocase[0] = 1'b0;
    lit_bytes[0][0] = "a";
    lit_bytes[0][1] = "b";
    lit_bytes[0][2] = "c";
    lit_bytes[0][3] = "d";
    load_patterns(0);
    active_bank <= 1'b0;
    set_text("zzabxdzz");
    build_expected(TAG_W'(3));
    stale_tag = 7;
    release_first = releases;
    run_text(TAG_W'(3), "hits after a dropped replay");
    stale_tag = -1;
    if (releases - release_first == 2) begin
      passed++;
      $display("  pass  the stale replay and the job's own were both released");
    end else begin
      failed++;
      $display("  FAIL  %0d replays released, want 2", releases - release_first);
    end

    $display("test: a job whose last byte is at stream offset 2^32 - 1");
    text_base = '1 - POS_W'(11);
    set_text("zzabxdzzabcd");
    build_expected(TAG_W'(5));
    run_text(TAG_W'(5), "'abcd' over 'zzabxdzzabcd' up to the last stream offset");
    text_base = POS_W'(BASE);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
