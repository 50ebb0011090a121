// Verifier lane checker

module ppk_verify_check
  import ppk_pkg::*;
#(
    parameter int unsigned FLIGHT_COUNT_W = 6
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  cand_valid,
    input logic                                  cand_ready,
    input ppk_cand_t                             cand,
    input ppk_watermark_t                        lane_watermark,
    input logic           [EVENTS_PER_CYCLE-1:0] event_valid,
    input logic                                  event_ready,
    input ppk_event_t     [EVENTS_PER_CYCLE-1:0] events,
    input ppk_watermark_t                        watermark,
    input logic                                  compare_done,
    input logic           [                 1:0] confirmed,
    input logic           [                 1:0] confirm_new,
    input logic           [                31:0] confirm_pending,
    input logic                                  confirm,

    // Reads of each stage as they enter its read step
    input logic                                        index_push,
    input logic             [INDEX_REQS-1:0]           index_req_valid,
    input logic             [INDEX_REQS-1:0][STORE_BANKS-1:0] index_req_bank,
    input logic                                        walk_push,
    input ppk_verify_hits_t                            walk_item,
    input logic                                        fetch_push,
    input ppk_verify_item_t                            fetch_item,
    input logic             [ITEM_WORDS-1:0]           fetch_req_valid,
    input logic             [ITEM_WORDS-1:0][STORE_BANKS-1:0] fetch_req_bank,
    input logic                                        pair_push,
    input logic             [                 1:0]     pair_present,
    input ppk_verify_pick_t [                 1:0]     pair_pick,
    input logic                                        fanout_push,
    input logic             [                 1:0]     fanout_present,
    input logic             [                 1:0]     fanout_has_records,
    input logic             [                 1:0][RULE_ADDR_W-1:0] fanout_rule_base,
    input logic             [                 1:0][      REC_W-1:0] fanout_rec,
    input logic             [                 1:0][FANOUT_CNT_W-1:0] fanout_cnt,

    // History windows and candidates in flight
    input logic             [VERIFY_WINDOWS-1:0]       window_free,
    input logic                                        window_alloc,
    input logic             [VERIFY_WINDOWS-1:0]       window_taken,
    input logic             [VERIFY_WINDOWS-1:0]       window_release,
    input logic             [                 1:0]     compare_release,
    input logic             [                 1:0][VERIFY_WINDOW_W-1:0] compare_window,
    input logic                                        walk_release,
    input logic             [VERIFY_WINDOW_W-1:0]      walk_window,
    input logic                                        walk_drop,
    input logic             [FLIGHT_COUNT_W-1:0]       flight_count,
    input logic             [FLIGHT_COUNT_W-1:0]       beyond_count
);

  logic                       event_taken;
  logic                       last_valid_q;
  logic           [TAG_W-1:0] last_tag_q;
  logic           [POS_W-1:0] last_pos_q;
  logic                       cand_taken;
  logic                       cand_seen_q;
  logic           [TAG_W-1:0] cand_tag_q;
  logic           [POS_W-1:0] cand_pos_q;
  logic                       cand_new_job;
  ppk_watermark_t             lane_last_q;
  logic                       lane_new_job;
  ppk_watermark_t             mark_last_q;
  logic                       mark_restart_q;
  logic           [     32:0] confirm_owed_q;
  logic           [     32:0] confirm_held;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag and end position are ordered
  ppk_event_t                 first_event;
  /* verilator lint_on UNUSEDSIGNAL */

  assign event_taken = event_ready && (event_valid != '0);
  assign first_event = events[0];
  assign cand_taken = cand_valid && cand_ready;

  // A lane sends its jobs one after another and orders each job's items, which its own
  // checker proves. A tag that comes back or an item below the last one of its tag therefore
  // starts a new job, and a tag is reused only after its earlier job has completed.
  assign cand_new_job = cand_taken && cand_seen_q &&
                        ((cand.tag != cand_tag_q) || (cand.pos < cand_pos_q));
  assign lane_new_job = (lane_watermark.tag != lane_last_q.tag) ||
                        (lane_watermark.pos < lane_last_q.pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_seen_q <= 1'b0;
      cand_tag_q  <= '0;
      cand_pos_q  <= '0;
      lane_last_q <= '0;
    end else begin
      lane_last_q <= lane_watermark;
      if (cand_taken) begin
        cand_seen_q <= 1'b1;
        cand_tag_q  <= cand.tag;
        cand_pos_q  <= cand.pos;
      end
    end
  end

  // Free only windows in use, each once, and take only a free one
  assert property (@(posedge clk) disable iff (!rst_n) (window_release & window_free) == '0)
  else $error("history window freed while free");

  assert property (@(posedge clk) disable iff (!rst_n)
    window_alloc |-> ((window_taken & window_free) == window_taken) && $onehot(window_taken))
  else $error("history window taken while in use");

  assert property (@(posedge clk) disable iff (!rst_n)
    (compare_release == 2'b11) |-> (compare_window[0] != compare_window[1]))
  else $error("compare freed one history window twice");

  for (genvar slot = 0; slot < 2; slot++) begin : g_release
    assert property (@(posedge clk) disable iff (!rst_n)
      compare_release[slot] |-> (32'(compare_window[slot]) < VERIFY_WINDOWS))
    else $error("compare freed a window that does not exist");

    assert property (@(posedge clk) disable iff (!rst_n)
      (compare_release[slot] && walk_release) |-> (compare_window[slot] != walk_window))
    else $error("walk and compare freed one history window");
  end

  // Drop a candidate at the walk only while it is the oldest in flight
  assert property (@(posedge clk) disable iff (!rst_n) beyond_count <= flight_count)
  else $error("more candidates past the walk than in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_drop |-> (beyond_count == '0) && (flight_count != '0))
  else $error("candidate dropped at the walk behind an older one");

  // Lane side of the item handshake
  assert property (@(posedge clk) disable iff (!rst_n) (cand_valid && !cand_ready) |=> cand_valid)
  else $error("candidate valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n) (cand_valid && !cand_ready) |=> $stable(
      cand
  ))
  else $error("candidate changed before ready");

  // Hold an event group until the tracker takes it
  assert property (@(posedge clk) disable iff (!rst_n)
    ((event_valid != '0) && !event_ready) |=> ($stable(
      event_valid
  ) && $stable(
      events
  )))
  else $error("event group changed before ready");

  // Fill event slots from slot 0 up
  assert property (@(posedge clk) disable iff (!rst_n) ((event_valid & (event_valid + 1'b1)) == '0))
  else $error("event slots not contiguous");

  // Keep every group at one end position
  for (genvar slot = 1; slot < EVENTS_PER_CYCLE; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
      event_valid[slot] |-> ((events[slot].end_pos == events[0].end_pos) &&
                             (events[slot].tag == events[0].tag)))
    else $error("event group mixes positions");
  end

  // Send events of one job in end position order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (event_taken) begin
      last_valid_q <= 1'b1;
      last_tag_q   <= first_event.tag;
      last_pos_q   <= first_event.end_pos;
    end else if (cand_new_job && (cand.tag == last_tag_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (event_taken && last_valid_q && (first_event.tag == last_tag_q)) |->
        (first_event.end_pos >= last_pos_q))
  else $error("event end position went back");

  // Never pass an event still to be sent
  assert property (@(posedge clk) disable iff (!rst_n)
    ((event_valid != '0) && (first_event.tag == watermark.tag)) |->
        ({1'b0, first_event.end_pos} >= watermark.pos))
  else $error("watermark passed an unsent event");

  // Let the watermark restart once the lane starts a new job of the tag it shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_last_q    <= '0;
      mark_restart_q <= 1'b0;
    end else begin
      mark_last_q <= watermark;
      if (lane_new_job && (lane_watermark.tag == watermark.tag)) begin
        mark_restart_q <= 1'b1;
      end else if (watermark != mark_last_q) begin
        mark_restart_q <= 1'b0;
      end
    end
  end

  // The lane's mark is passed through while nothing is in flight, so the restart can show in
  // the cycle the lane starts the job
  assert property (@(posedge clk) disable iff (!rst_n)
    (!mark_restart_q && !(lane_new_job && (lane_watermark.tag == watermark.tag)) &&
     (watermark.tag == mark_last_q.tag)) |-> (watermark.pos >= mark_last_q.pos))
  else $error("watermark went back");

  // Count confirmations from the compare until they are pulsed on the status port
  assign confirm_held = 33'(confirm_pending) + 33'(confirm_new[0]) + 33'(confirm_new[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_owed_q <= '0;
    end else if (compare_done) begin
      confirm_owed_q <= confirm_owed_q + 33'(confirmed[0]) + 33'(confirmed[1]) - 33'(confirm);
    end else begin
      confirm_owed_q <= confirm_owed_q - 33'(confirm);
    end
  end

  // Hold every confirmation either in the register after the compare or in the count
  assert property (@(posedge clk) disable iff (!rst_n) confirm_held == confirm_owed_q)
  else $error("confirmation lost or made up");

  // Find a bank that a set of one-hot reads names more than once
  function automatic logic banks_clash(
      input logic [ITEM_WORDS+INDEX_REQS-1:0] valid,
      input logic [ITEM_WORDS+INDEX_REQS-1:0][STORE_BANKS-1:0] bank);
    logic [STORE_BANKS-1:0] seen;
    logic                   clash;
    seen  = '0;
    clash = 1'b0;
    for (int req = 0; req < ITEM_WORDS + INDEX_REQS; req++) begin
      if (valid[req]) begin
        clash = clash || ((seen & bank[req]) != '0);
        seen  = seen | bank[req];
      end
    end
    return clash;
  endfunction

  // Rule store banks of the records that a literal at the fanout reads
  function automatic logic [STORE_BANKS-1:0] record_banks(input logic [RULE_ADDR_W-1:0] rule_base,
                                                          input logic [REC_W-1:0] rec,
                                                          input logic [FANOUT_CNT_W-1:0] cnt);
    logic [STORE_BANKS-1:0] banks;
    logic [RULE_ADDR_W-1:0] word;
    int                     records;
    banks   = '0;
    records = int'(rec[0]) + ((cnt > FANOUT_CNT_W'(FANOUT_MAX)) ? FANOUT_MAX : int'(cnt));
    for (int index = 0; index < (FANOUT_MAX + 2) / 2; index++) begin
      word = rule_base + RULE_ADDR_W'(rec >> 1) + RULE_ADDR_W'(index);
      if (2 * index < records) begin
        banks[word[STORE_BANK_W-1:0]] = 1'b1;
      end
    end
    return banks;
  endfunction

  function automatic int record_words(input logic [REC_W-1:0] rec,
                                      input logic [FANOUT_CNT_W-1:0] cnt);
    int records;
    records = int'(rec[0]) + ((cnt > FANOUT_CNT_W'(FANOUT_MAX)) ? FANOUT_MAX : int'(cnt));
    return (records + 1) / 2;
  endfunction

  // Keep every item's literals a prefix of its places, with the candidate's last literal on top
  function automatic logic literals_packed(input logic [ITEM_LITERALS-1:0] present);
    return (present != '0) && ((present & (present + 1'b1)) == '0);
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_push |-> literals_packed(walk_item.present))
  else $error("walk item without literals or with a gap in its hit list");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> (fetch_item.present != '0))
  else $error("gathered item without literals");

  for (genvar literal = 0; literal + 1 < ITEM_LITERALS; literal++) begin : g_last
    assert property (@(posedge clk) disable iff (!rst_n)
      (walk_push && walk_item.present[literal] && walk_item.hit[literal].last) |->
          !walk_item.present[literal+1])
    else $error("walk item goes on past its candidate's last literal");
  end

  // Read at most twice in one stage for a bank and keep pairs within the fanout's six reads
  assert property (@(posedge clk) disable iff (!rst_n) fanout_push |->
      ((fanout_present != 2'b11) || !fanout_has_records[0] || !fanout_has_records[1] ||
       (record_words(fanout_rec[0], fanout_cnt[0]) + record_words(fanout_rec[1], fanout_cnt[1]) <=
        FANOUT_WORDS)))
  else $error("fanout pair reads more than six rule store words");

`ifndef PPK_IMAGE_OUTSIDE_LIMITS
  // One read per lane, bank and position, and whole candidates, for images within the limits.
  // A test that loads an image outside the limits defines PPK_IMAGE_OUTSIDE_LIMITS.
  assert property (@(posedge clk) disable iff (!rst_n) index_push |->
      !banks_clash({{ITEM_WORDS{1'b0}}, index_req_valid}, {{ITEM_WORDS{{STORE_BANKS{1'b0}}}},
                                                          index_req_bank}))
  else $error("index rows of one candidate in one bank");

  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |->
      !banks_clash({{INDEX_REQS{1'b0}}, fetch_req_valid}, {{INDEX_REQS{{STORE_BANKS{1'b0}}}},
                                                          fetch_req_bank}))
  else $error("literal words of one candidate in one bank");

  assert property (@(posedge clk) disable iff (!rst_n)
    (fanout_push && (fanout_present == 2'b11) && (fanout_has_records == 2'b11)) |->
        ((record_banks(fanout_rule_base[0], fanout_rec[0], fanout_cnt[0]) &
          record_banks(fanout_rule_base[1], fanout_rec[1], fanout_cnt[1])) == '0))
  else $error("rule store words of one fanout pair in one bank");

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_push |-> ((walk_item.present & {walk_item.hit[5].last, walk_item.hit[4].last,
                                         walk_item.hit[3].last, walk_item.hit[2].last,
                                         walk_item.hit[1].last, walk_item.hit[0].last}) != '0))
  else $error("candidate with more than six hits");

  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_push |-> ((fetch_item.present & {fetch_item.literal[5].last, fetch_item.literal[4].last,
                                           fetch_item.literal[3].last, fetch_item.literal[2].last,
                                           fetch_item.literal[1].last, fetch_item.literal[0].last})
                    != '0))
  else $error("candidate with more than four literal words");
`endif

  // Take literals to the compare in position order within each job
  // A new job of the last tag starts the order again, as for the events, since its earlier
  // job has left the lane by then.
  logic                   pick_seen_q;
  ppk_verify_head_t       pick_last_q;
  ppk_verify_head_t       pick_newest;

  assign pick_newest = pair_present[1] ? pair_pick[1].head : pair_pick[0].head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_seen_q <= 1'b0;
      pick_last_q <= '0;
    end else if (cand_new_job && (cand.tag == pick_last_q.tag)) begin
      pick_seen_q <= 1'b0;
    end else if (pair_push) begin
      pick_seen_q <= 1'b1;
      pick_last_q <= pick_newest;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (pair_push && pick_seen_q && (pair_pick[0].head.tag == pick_last_q.tag)) |->
        (pair_pick[0].head.pos >= pick_last_q.pos))
  else $error("compare took a literal of an earlier position");

  assert property (@(posedge clk) disable iff (!rst_n)
    (pair_push && pair_present[1] && (pair_pick[0].head.tag == pair_pick[1].head.tag)) |->
        (pair_pick[1].head.pos >= pair_pick[0].head.pos))
  else $error("compare paired a literal with an earlier one");

endmodule
