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

    // Give the error as soon as the burst is written, well before the record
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

    // Check that every offset was hit and the flag steps once from set to clear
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

  localparam int ORDER_RINGS = 8;
  localparam int ORDER_LANE_RINGS = 2;
  localparam int ORDER_FLOW = 3100;

  // Cycle a job's first payload read was accepted, or 0
  task automatic order_first_read(input int job, output longint unsigned first_read);
    longint unsigned last_beat;
    payload_reads(job, first_read, last_beat);
    if (first_read == '1) first_read = 0;
  endtask

  // Cycle a job's record address was first presented, or 0
  function automatic longint unsigned order_record(input int job);
    int entry;
    entry = release_record_entry(job);
    return (entry < 0) ? 0 : u_mem.wlog_present[entry];
  endfunction

  // A job on each of eight rings holds its flow while its record waits, with a lane job of
  // the same flow queued behind it. The held jobs are lane jobs on two rings and malformed
  // jobs on the others. Eight next jobs fit the lanes' queues, so none waits for a lane.
  task automatic order_round(input string what, input int write_latency, input bit start,
                             input longint signed idle_gap);
    int held [ORDER_RINGS];
    int next [ORDER_RINGS];
    longint unsigned record_at [ORDER_RINGS];
    longint unsigned seen_at [ORDER_RINGS];
    longint unsigned open_at;
    longint unsigned rung_at;
    longint signed gap;
    longint signed bound;
    int tag [ORDER_RINGS];
    int entry;
    int waiting;
    int early;
    int closed;
    int responses;
    int inversions;

    // Queue both jobs of every flow behind a closed write address channel
    tb_note($sformatf("%s: %0d flows, write responses after %0d cycles", what, ORDER_RINGS,
                      write_latency));
    u_mem.set_latency(4, 4, write_latency, write_latency);
    u_mem.aw_ready_pct = 0;
    tb_hold_doorbell = 1;
    for (int r = 0; r < ORDER_RINGS; r++) begin
      if (r < ORDER_LANE_RINGS) begin
        tb_random_payload(256, "abcdefgh");
        tb_plant(tb_signature(r), 200);
        submit_next(r, ORDER_FLOW + r, 0, start, 16);
      end else begin
        submit_malformed(r, 32'(ORDER_FLOW + r), 0, 0, 0, 32'h0, 0, 0, 0, 0);
      end
      held[r] = int'((tb_job_serial - 1) % JOBS);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    wait_cycles(1500);
    tb_hold_doorbell = 1;
    for (int r = 0; r < ORDER_RINGS; r++) begin
      tb_random_payload(64, "abcdefgh");
      submit_next(r, ORDER_FLOW + r, 0, start && r >= ORDER_LANE_RINGS, 16);
      next[r] = int'((tb_job_serial - 1) % JOBS);
    end
    tb_hold_doorbell = 0;
    tb_doorbells();
    rung_at = tb_cycle;
    wait_cycles(1500);
    waiting = 0;
    for (int r = 0; r < ORDER_RINGS; r++) begin
      order_first_read(next[r], seen_at[r]);
      if (seen_at[r] == 0) waiting++;
    end
    tb_note($sformatf("%s: %0d flows held with their next job queued", what, waiting));
    if (waiting < ORDER_RINGS / 2)
      tb_error($sformatf("%s: only %0d flows held when the write channel opened", what, waiting));

    // Open the channel and drain
    open_at = tb_cycle;
    u_mem.aw_ready_pct = 100;
    tb_drain(200000, {what, " jobs"});
    tb_wait_idle(20000, {what, ": idle"});
    u_mem.set_latency(4, 4, 4, 4);

    // Check the wait of each flow's next job after its held record
    bound = idle_gap + RELEASE_WAIT + ORDER_RINGS + RELEASE_READ_CLIENTS - 1;
    early = 0;
    closed = 0;
    responses = 0;
    for (int r = 0; r < ORDER_RINGS; r++) begin
      entry = release_record_entry(held[r]);
      record_at[r] = order_record(held[r]);
      tag[r] = (entry < 0) ? -1 : int'(u_mem.wlog_id[entry][CLIENT_TAG_W-1:0]);
      order_first_read(next[r], seen_at[r]);
      if (record_at[r] == 0 || seen_at[r] == 0) begin
        tb_error($sformatf("%s: ring %0d: no record of the held job or no payload read of the next one",
                           what, r));
        continue;
      end
      gap = longint'(seen_at[r]) - longint'(record_at[r]);
      if (gap <= 0) early++;
      if (write_latency > 100 && longint'(record_at[r]) - longint'(open_at) >= longint'(write_latency))
        responses++;
      tb_note($sformatf("%s: ring %0d tag %2d: held record presented at %0d, next job's payload read %0d cycles after it",
                        what, r, tag[r], longint'(record_at[r]) - longint'(open_at), gap));

      // A record presented before the next job was queued freed its flow while the
      // channel was still closed
      if (record_at[r] < rung_at) begin
        closed++;
        if (seen_at[r] > open_at)
          tb_error($sformatf("%s: ring %0d: flow %0d released only after the write channel opened",
                             what, r, ORDER_FLOW + r));
      end else if (gap > bound)
        tb_error($sformatf("%s: ring %0d: flow %0d released late, next job's payload read %0d cycles after the held record, bound %0d",
                           what, r, ORDER_FLOW + r, gap, bound));
    end

    // Count pairs of flows whose next jobs read in the other order than their records
    inversions = 0;
    for (int i = 0; i < ORDER_RINGS; i++)
      for (int j = 0; j < ORDER_RINGS; j++)
        if (record_at[i] < record_at[j] && seen_at[i] > seen_at[j]) inversions++;
    tb_note($sformatf("%s: %0d flows freed with the channel closed, %0d held until a write response returned, %0d next jobs read before their held record was presented, %0d pairs read out of record order, bound %0d",
                      what, closed, responses, early, inversions, bound));
    if (write_latency > 100 && responses < 2)
      tb_error($sformatf("%s: %0d records waited for a write response, so no tags waited together", what,
                         responses));
  endtask

  // Several flows held at once by their records, then released as the write side lets them
  task automatic test_release_order();
    ppk_ruleset rs;
    longint unsigned first_read;
    longint signed lane_gap;
    longint signed malformed_gap;
    int held;
    int next;
    tb_cycle_limit = 1000000;
    tb_memory_fixed(4);
    tb_init(ORDER_RINGS, 5);
    rs = tb_signature_set(8, 32'hD229_0002);
    tb_load(0, rs);
    tb_random_payload(256, "abcdefgh");
    submit_next(0, ORDER_FLOW + 20, 0, 1, 16);
    tb_drain(50000, "bank fill job");

    // Measure the idle paths from a held record to the next job's payload read
    tb_random_payload(256, "abcdefgh");
    submit_next(0, ORDER_FLOW + 21, 0, 1, 16);
    held = int'((tb_job_serial - 1) % JOBS);
    tb_random_payload(64, "abcdefgh");
    submit_next(0, ORDER_FLOW + 21, 0, 0, 16);
    next = int'((tb_job_serial - 1) % JOBS);
    tb_drain(50000, "idle lane path");
    tb_wait_idle(20000, "idle after the lane path");
    order_first_read(next, first_read);
    lane_gap = longint'(first_read) - longint'(order_record(held));
    submit_malformed(4, 32'(ORDER_FLOW + 22), 0, 0, 0, 32'h0, 0, 0, 0, 0);
    held = int'((tb_job_serial - 1) % JOBS);
    tb_random_payload(64, "abcdefgh");
    submit_next(4, ORDER_FLOW + 22, 0, 1, 16);
    next = int'((tb_job_serial - 1) % JOBS);
    tb_drain(50000, "idle malformed path");
    tb_wait_idle(20000, "idle after the malformed path");
    order_first_read(next, first_read);
    malformed_gap = longint'(first_read) - longint'(order_record(held));
    tb_note($sformatf("idle engine: next job's payload read %0d cycles after a lane job's record, %0d after a malformed one's",
                      lane_gap, malformed_gap));

    order_round("fast write responses", 4, 1, (lane_gap > malformed_gap) ? lane_gap : malformed_gap);
    order_round("slow write responses", 400, 0, (lane_gap > malformed_gap) ? lane_gap : malformed_gap);
  endtask
