// Record timing and tag release tests

  localparam int FORMED_FIRST = -20;
  localparam int FORMED_LAST = 2;
  localparam int FORMED_TRIES = 4;
  localparam int FORMED_FLOW = 2800;
  localparam int FORMED_LENGTH = 1024;
  // Latest error offset from the record's write address that the record can still carry:
  // formed five cycles before its address, and the error accepted two cycles before that
  localparam int FORMED_BOUNDARY = -7;

  byte unsigned formed_bytes [FORMED_LENGTH];

  // Payload of every swept job. Its 48 matches lie in the first 600 bytes and fill two
  // result bursts exactly, so that no result data is ahead of the record at the job's end.
  function automatic void formed_build_payload();
    tb_random_payload(FORMED_LENGTH, "abcdefgh ");
    for (int m = 0; m < 48; m++) tb_plant(tb_signature(m % 8), 10 + 12 * m);
    for (int i = 0; i < FORMED_LENGTH; i++) formed_bytes[i] = tb_payload[i];
  endfunction

  // Cycle the last payload beat of a job returned, or 0 while it is still to come
  function automatic longint unsigned formed_last_beat(input int job, input int since);
    longint unsigned last_byte;
    int e;
    last_byte = job_seg_addr[job*SEGMENTS] + job_seg_len[job*SEGMENTS] - 1;
    for (int i = since; i < u_mem.rlog_count; i++) begin
      e = i % u_mem.LOG_SIZE;
      if (u_mem.rlog_addr[e] <= last_byte && u_mem.rlog_addr[e] + 32 * (u_mem.rlog_len[e] + 1) > last_byte)
        return u_mem.rlog_last[e];
    end
    return 0;
  endfunction

  // One job whose result burst at the given byte gets SLVERR, accepted at lead + offset after the last
  // payload beat, or as soon as possible when early is set. Returns the offset from the
  // record's write address, the lead seen and the record's RESULT_ERROR flag.
  task automatic formed_case(input int number, input int burst, input int offset, input int lead,
                             input bit early, output int seen, output int seen_lead, output bit flagged,
                             output longint unsigned accepted, output longint unsigned last_beat);
    logic [63:0] low;
    longint unsigned record;
    longint unsigned limit;
    int since_write;
    int since_read;
    int job;

    // Submit the job with the doorbell held, arm the hold, then ring
    tb_payload_len = FORMED_LENGTH;
    for (int i = 0; i < FORMED_LENGTH; i++) tb_payload[i] = formed_bytes[i];
    js_raw = 1;
    js_seg_addr[0] = PAYLOAD_AREA + 64'h40_0000 + 64'h1000 * (number % 256) + 64'h20;
    js_seg_len[0] = FORMED_LENGTH;
    for (int k = 1; k < SEGMENTS; k++) js_seg_len[k] = 0;
    js_result_addr = RESULT_AREA + 64'h40_0000 + 64'h400 * (number % 1024) + 64'h80;
    js_allow = 16'd1 << ST_RESULT_ERROR;
    since_write = u_mem.wlog_count;
    since_read = u_mem.rlog_count;
    tb_hold_doorbell = 1;
    submit_next(0, FORMED_FLOW, 0, 1, 64);
    job = int'((tb_job_serial - 1) % JOBS);
    tb_job_defaults();
    low = job_result_addr[job] + 64'(burst);
    u_mem.hold_response(low, low + 8, 2'b10);
    tb_hold_doorbell = 0;
    tb_doorbells();

    // Place the response once the burst is written and the last payload beat is in
    limit = tb_cycle + 20000;
    do begin
      @(posedge clk);
      last_beat = formed_last_beat(job, since_read);
      if (early && u_mem.hold_slot >= 0) void'(u_mem.release_response(u_mem.now));
    end while ((last_beat == 0 || u_mem.hold_armed) && tb_cycle < limit);
    if (early) void'(u_mem.release_response(u_mem.now));
    else if (!u_mem.release_response(last_beat + longint'(lead + offset - 1))) begin
      tb_error($sformatf("case %0d: no result burst at byte %0d was written", number, burst));
      u_mem.hold_armed = 0;
    end
    tb_drain(20000, "swept job");
    tb_wait_idle(20000, "idle after the swept job");

    record = record_write(job);
    accepted = u_mem.hold_taken;
    seen = int'(longint'(accepted) - longint'(record));
    seen_lead = int'(longint'(record) - longint'(last_beat));
    flagged = job_status[job][ST_RESULT_ERROR];
    if (record == 0 || accepted == 0)
      tb_error($sformatf("case %0d: record write at %0d, held response at %0d", number, record, accepted));
    result_error_check(since_write, low, low + 8, $sformatf("case %0d", number));
  endtask

  // Sweep the error on one result burst across the cycles around the record's formation
  task automatic formed_sweep(input string what, input int burst, inout int number);
    bit hit [FORMED_FIRST:FORMED_LAST];
    bit set_seen [FORMED_FIRST:FORMED_LAST];
    bit clear_seen [FORMED_FIRST:FORMED_LAST];
    longint unsigned accepted;
    longint unsigned last_beat;
    int lead;
    int seen;
    int seen_lead;
    int highest_set;
    int lowest_clear;
    bit flagged;
    for (int d = FORMED_FIRST; d <= FORMED_LAST; d++) begin
      hit[d] = 0;
      set_seen[d] = 0;
      clear_seen[d] = 0;
    end

    // Error accepted long before the job's last payload beat, so before any record
    tb_note($sformatf("%s: error response as soon as the burst is written", what));
    formed_case(number, burst, 0, 0, 1, seen, seen_lead, flagged, accepted, last_beat);
    tb_note($sformatf("case %0d: error accepted at offset %0d from the record's write address, RESULT_ERROR %0d",
                      number, seen, flagged));
    if (seen >= FORMED_FIRST)
      tb_error($sformatf("case %0d: the early error was accepted at offset %0d, inside the swept window",
                         number, seen));
    if (!flagged)
      tb_error($sformatf("%s: record WITHOUT RESULT_ERROR for an error accepted %0d cycles before its write address",
                         what, -seen));
    lead = seen_lead;
    number++;
    tb_note($sformatf("%s: record write address %0d cycles after the last payload beat", what, lead));

    // Aim at each offset, correcting the lead from each job until the offset is hit
    for (int d = FORMED_FIRST; d <= FORMED_LAST; d++)
      for (int t = 0; t < FORMED_TRIES && !hit[d]; t++) begin
        formed_case(number, burst, d, lead, 0, seen, seen_lead, flagged, accepted, last_beat);
        tb_note($sformatf("case %0d: aimed at offset %0d, error accepted at offset %0d from the record's write address (lead %0d), RESULT_ERROR %0d",
                          number, d, seen, seen_lead, flagged));
        number++;
        lead = seen_lead;
        if (seen >= FORMED_FIRST && seen <= FORMED_LAST) begin
          hit[seen] = 1;
          if (flagged) set_seen[seen] = 1;
          else clear_seen[seen] = 1;
        end
        if (seen > FORMED_BOUNDARY && flagged)
          tb_error($sformatf("%s: RESULT_ERROR for an error accepted at offset %0d from the record's write address, after the record was formed",
                             what, seen));
        if (seen <= FORMED_BOUNDARY && !flagged)
          tb_error($sformatf("%s: record WITHOUT RESULT_ERROR for an error accepted %0d cycles before its write address, at least two cycles before the record was formed",
                             what, -seen));
      end

    // Every offset hit, and one step from set to clear
    highest_set = FORMED_FIRST - 1;
    lowest_clear = FORMED_LAST + 1;
    for (int d = FORMED_FIRST; d <= FORMED_LAST; d++) begin
      if (!hit[d]) tb_error($sformatf("%s: offset %0d from the record's write address was never hit", what, d));
      if (set_seen[d] && clear_seen[d])
        tb_error($sformatf("%s: offset %0d gave records with and without RESULT_ERROR", what, d));
      if (set_seen[d] && d > highest_set) highest_set = d;
      if (clear_seen[d] && d < lowest_clear) lowest_clear = d;
    end
    tb_note($sformatf("%s: RESULT_ERROR up to offset %0d, clear from offset %0d", what, highest_set,
                      lowest_clear));
    if (highest_set >= lowest_clear)
      tb_error($sformatf("%s: RESULT_ERROR at offset %0d but not at the earlier offset %0d", what,
                         highest_set, lowest_clear));
  endtask

  // SLVERR on the first and on the last result burst, swept across the record's formation
  task automatic test_result_error_formed();
    ppk_ruleset rs;
    int number;
    tb_cycle_limit = 1000000;
    tb_memory_fixed(20);
    u_mem.set_latency(20, 20, 2, 2);
    u_mem.keep_failed_writes = 1;
    tb_init(1, 5);
    rs = tb_signature_set(8, 32'hC0F4_0001);
    tb_load(0, rs);
    formed_build_payload();
    number = 0;
    formed_sweep("first result burst", 0, number);
    formed_sweep("last result burst", 128, number);
    u_mem.keep_failed_writes = 0;
  endtask
