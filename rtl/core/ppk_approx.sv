// Distance-one approximate matcher

module ppk_approx
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pattern table writes
    input logic          table_wr_valid,
    input ppk_table_wr_t table_wr,
    input logic          active_bank,

    // Lane bytes
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [     TAG_W-1:0]      in_tag,
    input  logic [    SLOT_W-1:0]      in_slot,
    input  logic [     POS_W-1:0]      in_pos,
    input  logic [LANE_BYTES-1:0]      in_byte_valid,
    input  logic [LANE_BYTES-1:0][7:0] in_bytes,
    input  logic [LANE_BYTES-1:0][7:0] in_folded,
    input  logic                       in_restart,
    input  logic                       in_replay,

    // Hits for the verifier
    output logic           approx_cand_valid,
    input  logic           approx_cand_ready,
    output ppk_cand_t      approx_cand,
    output ppk_watermark_t approx_watermark,
    output ppk_watermark_t approx_early_watermark,

    // Banks that queued hits still read
    output logic [1:0] bank_busy,

    // Tail bytes a job start must replay, per bank
    output logic [1:0][5:0] replay_bytes,

    // Tail replay into the spare state set, one per lane job in start order
    input  logic               replay_valid,
    output logic               replay_ready,
    input  ppk_approx_replay_t replay_beat,
    input  logic               replay_live,
    output logic               replay_release,
    output logic [TAG_W-1:0]   replay_release_tag
);

  localparam int unsigned LITS = APPROX_LITS;
  localparam int unsigned BITS = APPROX_MAX_LEN + 1;
  localparam int unsigned BANKS_LOCAL = 2;
  localparam int unsigned HITS = LANE_BYTES * LITS;
  localparam int unsigned STEP_W = $clog2(LANE_BYTES);
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned LENGTH_W = $clog2(APPROX_MAX_LEN);

  typedef struct packed {
    logic [FANOUT_CNT_W-1:0] fanout_cnt;
    logic [REC_W-1:0]        fanout_rec;
    logic                    nocase;
    logic [LENGTH_W-1:0]        len_m1;
  } info_t;

  typedef struct packed {
    logic [BITS-1:0] exact;
    logic [BITS-1:0] substitution;
    logic [BITS-1:0] deletion;
    logic [BITS-1:0] insertion;
  } state_t;

  typedef struct packed {
    logic [TAG_W-1:0]                     tag;
    logic [SLOT_W-1:0]                    slot;
    logic [POS_W-1:0]                     pos;
    logic                                 bank;
    logic [LANE_BYTES-1:0][LITS-1:0][2:0] masks;
  } beat_t;

  // Empty prefix matched exactly and with a substitution, first pattern byte deleted
  localparam state_t STATE_START = {BITS'(1), BITS'(1), BITS'(2), BITS'(0)};

  // Tables, two banks
  logic             [APPROX_MAX_LEN*8-1:0]                pattern_q       [BANKS_LOCAL] [LITS];
  info_t                                                  info_q          [BANKS_LOCAL] [LITS];
  logic             [            LITS-1:0]                present_q       [BANKS_LOCAL];
  logic             [     BANKS_LOCAL-1:0]                fill_open_q;
  logic             [     BANKS_LOCAL-1:0][LENGTH_W:0]    length_max_q;
  logic             [        LENGTH_W:0]                  write_length;
  logic                                                   write_approx;

  // Input stage
  logic                                                   take;
  logic                                                   a_valid_q;
  logic             [           TAG_W-1:0]                a_tag_q;
  logic             [          SLOT_W-1:0]                a_slot_q;
  logic             [           POS_W-1:0]                a_pos_q;
  logic             [      LANE_BYTES-1:0]                a_byte_valid_q;
  logic             [      LANE_BYTES-1:0][     7:0]      a_bytes_q;
  logic             [      LANE_BYTES-1:0][     7:0]      a_folded_q;
  logic                                                   a_restart_q;
  logic                                                   a_replay_q;
  logic                                                   a_bank_q;

  // Spare state set, rebuilt from the next job's tail while the current job scans
  logic                                                   side_take;
  logic                                                   a_side_q;
  logic                                                   spare_full_q;
  logic             [           TAG_W-1:0]                spare_tag_q;
  logic                                                   spare_match;
  logic                                                   spare_stale;
  logic                                                   queue_room;
  logic             [      LANE_BYTES-1:0]                step_valid;
  state_t           [            LITS-1:0]                spare_q;

  // Match state and hit stage
  state_t           [            LITS-1:0]                state_q;
  state_t           [            LITS-1:0]                state_next;
  logic             [      LANE_BYTES-1:0][LITS-1:0][2:0] masks;
  logic                                                   b_valid_q;
  logic                                                   b_hit;
  beat_t                                                  b_beat_q;
  logic             [          MARK_W-1:0]                b_end_q;

  // Hit queue and serializer
  logic                                                   queue_in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue space is reserved by in_ready before a beat is taken
  logic                                                   queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   queue_out_valid;
  logic                                                   queue_out_ready;
  beat_t                                                  queue_head;
  logic             [         COUNT_W-1:0]                queue_count;
  logic             [          HITS*3-1:0]                head_masks;
  logic             [            HITS-1:0]                head_hits;
  logic             [            HITS-1:0]                sent_q;
  logic             [            HITS-1:0]                remaining;
  logic             [            HITS-1:0]                pick;
  logic             [      LANE_BYTES-1:0]                pick_steps;
  logic             [            LITS-1:0]                pick_lits;
  logic             [          STEP_W-1:0]                pick_step;
  logic             [                 2:0]                pick_mask;
  logic                                                   pick_last;
  logic                                                   pick_take;
  logic                                                   out_load;
  logic                                                   out_valid_q;
  ppk_cand_t                                              out_cand_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The case flag matters to the steps only
  info_t                                                  pick_info;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved fields of the info beat
  ppk_approx_info_t                                       write_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   write_present;

  logic             [     BANKS_LOCAL-1:0][COUNT_W-1:0] queued_q;

  // Progress
  logic             [           TAG_W-1:0]                last_tag_q;
  logic             [          MARK_W-1:0]                last_end_q;
  ppk_watermark_t                                         watermark_q;

  // Accept pattern and info beats, forget literals of an earlier fill
  assign write_info = ppk_approx_info_t'(table_wr.data);
  assign write_present = (write_info.len_m1 >= 6'(APPROX_MIN_LEN - 1)) &&
                         (write_info.len_m1 <= 6'(APPROX_MAX_LEN - 1));
  assign write_approx = table_wr_valid && (table_wr.table_id == TABLE_APPROX) && !table_wr.addr[7];
  assign write_length = (LENGTH_W + 1)'(write_info.len_m1[LENGTH_W-1:0]) + 1'b1;

  for (genvar bank = 0; bank < BANKS_LOCAL; bank++) begin : g_bank
    logic bank_write;
    logic fill_start;

    assign bank_write = table_wr_valid && (table_wr.bank == 1'(bank));
    assign fill_start = bank_write && !fill_open_q[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_open_q[bank] <= 1'b0;
      end else if (bank_write) begin
        fill_open_q[bank] <= !table_wr.last;
      end
    end

    // Keep the longest present literal of the bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        length_max_q[bank] <= '0;
      end else if (write_approx && (table_wr.bank == 1'(bank)) && table_wr.addr[0] &&
                   write_present && (fill_start || (write_length > length_max_q[bank]))) begin
        length_max_q[bank] <= write_length;
      end else if (fill_start) begin
        length_max_q[bank] <= '0;
      end
    end

    // Replay the longest literal rounded up to four bytes, since a match with one inserted
    // byte that ends at the first new byte starts that far back
    always_comb begin
      logic [LENGTH_W:0] rounded;
      rounded = (length_max_q[bank] + (LENGTH_W + 1)'(3)) & ~(LENGTH_W + 1)'(3);
      replay_bytes[bank] = 6'(rounded);
    end

    for (genvar lit = 0; lit < LITS; lit++) begin : g_lit
      logic info_write;

      assign info_write = write_approx && (table_wr.bank == 1'(bank)) &&
                          (table_wr.addr[6:0] == 7'(2 * lit + 1));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          present_q[bank][lit] <= 1'b0;
        end else if (info_write) begin
          present_q[bank][lit] <= write_present;
        end else if (fill_start) begin
          present_q[bank][lit] <= 1'b0;
        end
      end
    end
  end

  // Write patterns and fanout fields from one block, one word per beat
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS_LOCAL; bank++) begin
      for (int lit = 0; lit < LITS; lit++) begin
        if (write_approx && (table_wr.bank == 1'(bank)) && (table_wr.addr[6:0] == 7'(2 * lit))) begin
          pattern_q[bank][lit] <= table_wr.data;
        end
        if (write_approx && (table_wr.bank == 1'(bank)) &&
            (table_wr.addr[6:0] == 7'(2 * lit + 1))) begin
          info_q[bank][lit] <= {
            write_info.fanout_cnt,
            write_info.fanout_rec,
            write_info.nocase,
            LENGTH_W'(write_info.len_m1)
          };
        end
      end
    end
  end

  // Leave room in the queue for every beat in flight. A job's first beat also waits for the
  // spare set to hold its replayed tail.
  assign queue_room = (queue_count + COUNT_W'(a_valid_q) + COUNT_W'(b_valid_q)) < COUNT_W'(DEPTH);
  assign spare_match = spare_full_q && replay_live && (spare_tag_q == in_tag);
  assign in_ready = queue_room && (!in_restart || spare_match);
  assign take = in_valid && in_ready;

  // Replay beats take stage A in cycles that lane beats leave free
  assign replay_ready = !spare_full_q && !take;
  assign side_take = replay_valid && replay_ready;

  // Drop a replay whose job is gone, or whose job sent no byte before the next one started
  assign spare_stale = spare_full_q && (!replay_live ||
                                        (in_valid && in_restart && (spare_tag_q != in_tag)));
  assign replay_release = (take && in_restart) || (spare_stale && replay_live);
  assign replay_release_tag = spare_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_full_q <= 1'b0;
      spare_tag_q <= '0;
      a_side_q <= 1'b0;
    end else begin
      a_side_q <= side_take;
      if (side_take && replay_beat.first) begin
        spare_tag_q <= replay_beat.tag;
      end
      if (spare_stale || (take && in_restart)) begin
        spare_full_q <= 1'b0;
      end else if (side_take && replay_beat.last) begin
        spare_full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      a_tag_q <= in_tag;
      a_slot_q <= in_slot;
      a_pos_q <= in_pos;
      a_byte_valid_q <= in_byte_valid;
      a_bytes_q <= in_bytes;
      a_folded_q <= in_folded;
      a_restart_q <= in_restart;
      a_replay_q <= in_replay;
      a_bank_q <= active_bank;
    end else if (side_take) begin
      a_byte_valid_q <= replay_beat.byte_valid;
      a_bytes_q <= replay_beat.bytes;
      a_folded_q <= replay_beat.folded;
      a_restart_q <= replay_beat.first;
      a_replay_q <= 1'b1;
      a_bank_q <= replay_beat.bank;
    end
  end

  // Lane replay beats only rebuild the prefilter, the spare set already holds the tail
  assign step_valid = a_byte_valid_q & {LANE_BYTES{a_side_q || !a_replay_q}};

  // Four bit-parallel steps per literal: exact, one substitution, one deletion, one insertion
  for (genvar lit = 0; lit < LITS; lit++) begin : g_match
    logic  [APPROX_MAX_LEN*8-1:0]      pattern;
    /* verilator lint_off UNUSEDSIGNAL */
    // Fanout fields are read when a hit is sent
    info_t                             info;
    /* verilator lint_on UNUSEDSIGNAL */
    logic  [           LENGTH_W-1:0]      length_m1;
    logic                              nocase;
    logic                              enabled;
    logic  [      LANE_BYTES-1:0][2:0] lit_masks;

    assign pattern = a_bank_q ? pattern_q[1][lit] : pattern_q[0][lit];
    assign info = a_bank_q ? info_q[1][lit] : info_q[0][lit];
    assign length_m1 = info.len_m1;
    assign nocase = info.nocase;
    assign enabled = a_bank_q ? present_q[1][lit] : present_q[0][lit];

    always_comb begin
      logic   [BITS-1:0] exact;
      logic   [BITS-1:0] substitution;
      logic   [BITS-1:0] deletion;
      logic   [BITS-1:0] insertion;
      logic   [BITS-1:0] step_exact;
      logic   [BITS-1:0] step_substitution;
      logic   [BITS-1:0] step_deletion;
      logic   [BITS-1:0] step_insertion;
      logic   [BITS-1:0] match;
      logic   [BITS-2:0] end_insertion;
      logic   [BITS-2:0] end_substitution;
      logic   [BITS-2:0] end_deletion;
      logic   [     7:0] value;
      state_t            start;
      if (a_side_q) begin
        start = a_restart_q ? STATE_START : spare_q[lit];
      end else begin
        start = a_restart_q ? spare_q[lit] : state_q[lit];
      end
      exact = start.exact;
      substitution = start.substitution;
      deletion = start.deletion;
      insertion = start.insertion;
      lit_masks = '0;
      for (int index = 0; index < LANE_BYTES; index++) begin
        value = nocase ? a_folded_q[index] : a_bytes_q[index];
        match[0] = 1'b0;
        for (int bit_index = 1; bit_index < BITS; bit_index++) begin
          match[bit_index] = (pattern[(bit_index-1)*8+:8] == value);
        end
        step_exact = ((exact << 1) & match) | BITS'(1);
        step_substitution = ((substitution << 1) & match) | (exact << 1) | BITS'(1);
        step_deletion = (step_exact << 1) | ((deletion << 1) & match);
        step_insertion = exact | ((insertion << 1) & match);
        end_insertion = step_insertion[BITS-1:1];
        end_substitution = step_substitution[BITS-1:1];
        end_deletion = step_deletion[BITS-1:1];
        if (step_valid[index]) begin
          exact = step_exact;
          substitution = step_substitution;
          deletion = step_deletion;
          insertion = step_insertion;
          lit_masks[index] = {end_insertion[length_m1], end_substitution[length_m1],
                              end_deletion[length_m1]} & {3{enabled && !a_replay_q}};
        end
      end
      state_next[lit] = enabled ? {exact, substitution, deletion, insertion} : STATE_START;
    end

    for (genvar index = 0; index < LANE_BYTES; index++) begin : g_step
      assign masks[index][lit] = lit_masks[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {LITS{STATE_START}};
      b_valid_q <= 1'b0;
      last_tag_q <= '0;
      last_end_q <= '0;
    end else begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        state_q <= state_next;
        last_tag_q <= a_tag_q;
        last_end_q <= {1'b0, a_pos_q} + MARK_W'($countones(a_byte_valid_q));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_side_q) begin
      spare_q <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_beat_q.tag <= a_tag_q;
      b_beat_q.slot <= a_slot_q;
      b_beat_q.pos <= a_pos_q;
      b_beat_q.bank <= a_bank_q;
      b_beat_q.masks <= masks;
      b_end_q <= {1'b0, a_pos_q} + MARK_W'($countones(a_byte_valid_q));
    end
  end

  // Queue beats with hits
  // Reduce the masks after stage B, to keep the reduction off the end of the step chain
  assign b_hit = (b_beat_q.masks != '0);
  assign queue_in_valid = b_valid_q && b_hit;

  ppk_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  (b_beat_q),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_head),
      .count    (queue_count)
  );

  // Send the head beat's hits in position order
  assign head_masks = queue_head.masks;

  always_comb begin
    for (int hit = 0; hit < HITS; hit++) begin
      head_hits[hit] = (head_masks[hit*3+:3] != '0);
    end
    remaining = head_hits & ~sent_q;
    pick = remaining & (~remaining + 1'b1);
    pick_last = ((remaining & ~pick) == '0);
  end

  // Select the picked hit's fields with the one-hot pick, to keep an encoder off the path
  always_comb begin
    pick_mask = '0;
    pick_steps = '0;
    pick_lits = '0;
    for (int hit = 0; hit < HITS; hit++) begin
      pick_mask = pick_mask | (head_masks[hit*3+:3] & {3{pick[hit]}});
      pick_steps[hit/LITS] = pick_steps[hit/LITS] | pick[hit];
      pick_lits[hit%LITS] = pick_lits[hit%LITS] | pick[hit];
    end
    pick_step = '0;
    for (int step = 0; step < LANE_BYTES; step++) begin
      if (pick_steps[step]) begin
        pick_step = STEP_W'(step);
      end
    end
    pick_info = '0;
    for (int lit = 0; lit < LITS; lit++) begin
      if (pick_lits[lit]) begin
        pick_info = pick_info | (queue_head.bank ? info_q[1][lit] : info_q[0][lit]);
      end
    end
  end

  assign out_load = !out_valid_q || approx_cand_ready;
  assign pick_take = queue_out_valid && out_load;
  assign queue_out_ready = pick_take && pick_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (pick_take) begin
        sent_q <= pick_last ? '0 : (sent_q | pick);
      end
      if (out_load) begin
        out_valid_q <= queue_out_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      out_cand_q.tag <= queue_head.tag;
      out_cand_q.slot <= queue_head.slot;
      out_cand_q.pos <= queue_head.pos + POS_W'(pick_step);
      out_cand_q.kind <= CAND_APPROX;
      out_cand_q.buckets <= '0;
      out_cand_q.fanout_rec <= pick_info.fanout_rec;
      out_cand_q.fanout_cnt <= pick_info.fanout_cnt;
      out_cand_q.lit_len <= LIT_LEN_W'(pick_info.len_m1) + 1'b1;
      out_cand_q.len_mask <= pick_mask;
    end
  end

  assign approx_cand_valid = out_valid_q;
  assign approx_cand = out_cand_q;

  // Mark progress at the oldest beat that may still hold a hit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark_q <= '0;
    end else if (out_valid_q) begin
      watermark_q <= {out_cand_q.tag, 1'b0, out_cand_q.pos};
    end else if (queue_out_valid) begin
      watermark_q <= {queue_head.tag, 1'b0, queue_head.pos};
    end else if (b_valid_q && b_hit) begin
      watermark_q <= {b_beat_q.tag, 1'b0, b_beat_q.pos};
    end else if (a_valid_q) begin
      watermark_q <= {a_tag_q, 1'b0, a_pos_q};
    end else if (b_valid_q) begin
      watermark_q <= {b_beat_q.tag, b_end_q};
    end else begin
      watermark_q <= {last_tag_q, last_end_q};
    end
  end

  assign approx_watermark = watermark_q;

  // Give the stages' mark in the same cycle while no hit waits to be sent. A beat in A or B
  // bounds it at its start until B has tested it, and a beat entering the queue leaves
  // watermark_q at that same start, so the early mark never moves back.
  always_comb begin
    if (out_valid_q || queue_out_valid) begin
      approx_early_watermark = watermark_q;
    end else if (b_valid_q && b_hit) begin
      approx_early_watermark = {b_beat_q.tag, 1'b0, b_beat_q.pos};
    end else if (a_valid_q) begin
      approx_early_watermark = {a_tag_q, 1'b0, a_pos_q};
    end else if (b_valid_q) begin
      approx_early_watermark = {b_beat_q.tag, b_end_q};
    end else begin
      approx_early_watermark = {last_tag_q, last_end_q};
    end
  end

  // Count queued beats per bank, since the serializer reads fanout fields at the head.
  // A refill of such a bank must wait, or a hit would carry another slot's fanout.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS_LOCAL; bank++) begin
        queued_q[bank] <= queued_q[bank] +
                          COUNT_W'(queue_in_valid && (b_beat_q.bank == 1'(bank))) -
                          COUNT_W'(queue_out_ready && (queue_head.bank == 1'(bank)));
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS_LOCAL; bank++) begin
      bank_busy[bank] = (queued_q[bank] != '0) ||
                        (a_valid_q && (a_bank_q == 1'(bank))) ||
                        (b_valid_q && b_hit && (b_beat_q.bank == 1'(bank)));
    end
  end

endmodule
