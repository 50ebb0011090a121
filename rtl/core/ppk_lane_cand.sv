// Lane candidate merge and watermark

module ppk_lane_cand
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job start
    input logic                        start_valid,
    input logic                        start_entry,
    input logic [MARK_W-1:0]           start_scan_from,
    input logic [      1:0][TAG_W-1:0] entry_tag,

    // Entry whose items go out now
    input logic verify_entry,
    input logic verify_active,

    // Candidate groups from the prefilter stage
    input  logic                                    item_valid,
    output logic                                    item_ready,
    input  logic                                    item_tail,
    input  logic                                    item_entry,
    input  logic [     TAG_W-1:0]                   item_tag,
    input  logic [    SLOT_W-1:0]                   item_slot,
    input  logic [     POS_W-1:0]                   item_pos,
    input  logic [LANE_BYTES-1:0][     BUCKETS-1:0] item_fire,
    input  logic [LANE_BYTES-1:0]                   item_one_byte,
    input  logic [LANE_BYTES-1:0][       REC_W-1:0] item_fanout_rec,
    input  logic [LANE_BYTES-1:0][FANOUT_CNT_W-1:0] item_fanout_cnt,

    // Scan progress
    input logic              progress_valid,
    input logic              progress_entry,
    input logic [MARK_W-1:0] progress_end,
    input logic              progress_last,

    // Approximate matcher
    input  logic           approx_take_valid,
    input  logic           approx_take_entry,
    input  logic           approx_take_scan,
    input  logic           approx_take_last,
    input  logic           approx_cand_valid,
    output logic           approx_cand_ready,
    input  ppk_cand_t      approx_cand,
    input  ppk_watermark_t approx_watermark,
    input  ppk_watermark_t approx_early_watermark,

    // Verifier
    output logic           cand_valid,
    input  logic           cand_ready,
    output ppk_cand_t      cand,
    output ppk_watermark_t watermark,

    output logic [1:0] entry_done,
    output logic       merge_busy
);

  localparam int unsigned GROUP_FIFO_DEPTH = 16;
  localparam int unsigned TAIL_PLACES = 3;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP_FIFO_DEPTH + TAIL_PLACES + 1);
  localparam int unsigned ITEMS = 2 * LANE_BYTES;
  localparam int unsigned ITEM_W = $clog2(ITEMS);

  typedef struct packed {
    logic                                    entry;
    logic [TAG_W-1:0]                        tag;
    logic [SLOT_W-1:0]                       slot;
    logic [POS_W-1:0]                        pos;
    logic [LANE_BYTES-1:0][BUCKETS-1:0]      fire;
    logic [LANE_BYTES-1:0]                   one_byte;
    logic [LANE_BYTES-1:0][REC_W-1:0]        fanout_rec;
    logic [LANE_BYTES-1:0][FANOUT_CNT_W-1:0] fanout_cnt;
  } ppk_cand_group_t;

  // A bound is a position or, once the source has finished the job, open
  typedef struct packed {
    logic              open;
    logic [MARK_W-1:0] pos;
  } ppk_bound_t;

  ppk_cand_group_t                                    group_in;
  logic                                               group_in_ready;
  logic            [   GROUP_CNT_W-1:0]               group_count;
  ppk_cand_group_t                                    group;
  logic                                               group_valid;
  logic                                               group_pop;
  logic            [LANE_BYTES-1:0][     BUCKETS-1:0] group_fire;
  logic            [LANE_BYTES-1:0]                   group_one_byte;
  logic            [LANE_BYTES-1:0][       REC_W-1:0] group_rec;
  logic            [LANE_BYTES-1:0][FANOUT_CNT_W-1:0] group_cnt;
  logic            [     ITEMS-1:0]                   served_q;
  logic            [     ITEMS-1:0]                   group_items;
  logic            [     ITEMS-1:0]                   remaining;
  logic            [    ITEM_W-1:0]                   next_item;
  logic                                               last_item;
  ppk_cand_t                                          scan_cand;
  logic                                               scan_load;
  logic                                               scan_take;
  logic                                               scan_valid_q;
  logic                                               scan_entry_q;
  ppk_cand_t                                          scan_item_q;

  logic            [           1:0][      MARK_W-1:0] scan_pos_q;
  logic            [           1:0]                   scan_done_q;
  logic            [           1:0][      MARK_W-1:0] scan_from_q;
  logic            [           1:0]                   approx_seen_q;
  logic            [           1:0]                   approx_fed_q;
  logic            [           1:0]                   approx_scan_q;
  logic            [           1:0]                   approx_later_q;
  logic            [           1:0]                   approx_done_q;
  logic            [           1:0]                   entry_done_q;

  logic                                               entry;
  logic            [     TAG_W-1:0]                   tag;
  logic                                               scan_head;
  logic                                               group_head;
  logic                                               approx_head;
  ppk_bound_t                                         scan_bound;
  ppk_bound_t                                         approx_bound;
  ppk_bound_t                                         early_bound;
  ppk_bound_t                                         out_bound;
  logic                                               scan_go;
  logic                                               approx_go;
  logic                                               take_scan;
  logic                                               load;
  logic            [    MARK_W-1:0]                   mark;
  logic                                               finished;

  logic                                               cand_entry_q;
  logic                                               mark_entry_q;
  logic            [           1:0]                   mark_fresh_q;

  // Queue candidate groups
  always_comb begin
    group_in.entry = item_entry;
    group_in.tag = item_tag;
    group_in.slot = item_slot;
    group_in.pos = item_pos;
    group_in.fire = item_fire;
    group_in.one_byte = item_one_byte;
    group_in.fanout_rec = item_fanout_rec;
    group_in.fanout_cnt = item_fanout_cnt;
  end

  // Keep three places for a job's last three beats. A job that ends while the verifier holds
  // the lane then leaves the scan pipeline, and the next job's first bytes are scanned while
  // the verifier drains the FIFO.
  ppk_fifo #(
      .WIDTH($bits(ppk_cand_group_t)),
      .DEPTH(GROUP_FIFO_DEPTH + TAIL_PLACES)
  ) u_group_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .in_ready (group_in_ready),
      .in_data  (group_in),
      .out_valid(group_valid),
      .out_ready(group_pop),
      .out_data (group),
      .count    (group_count)
  );

  assign item_ready = group_in_ready &&
                      (item_tail || (group_count < GROUP_CNT_W'(GROUP_FIFO_DEPTH)));

  assign group_fire = group.fire;
  assign group_one_byte = group.one_byte;
  assign group_rec = group.fanout_rec;
  assign group_cnt = group.fanout_cnt;

  // Serialize a group, the prefilter item of a position ahead of its one-byte item
  always_comb begin
    for (int position = 0; position < LANE_BYTES; position++) begin
      group_items[2*position]   = (group_fire[position] != '0);
      group_items[2*position+1] = group_one_byte[position];
    end
    remaining = group_items & ~served_q;
    next_item = '0;
    for (int item = ITEMS - 1; item >= 0; item--) begin
      if (remaining[item]) begin
        next_item = ITEM_W'(item);
      end
    end
    last_item = ((remaining & ~(ITEMS'(1) << next_item)) == '0);
  end

  always_comb begin
    logic [1:0] position;
    position = next_item[ITEM_W-1:1];
    scan_cand = '0;
    scan_cand.tag = group.tag;
    scan_cand.slot = group.slot;
    scan_cand.pos = group.pos + POS_W'(position);
    if (next_item[0]) begin
      scan_cand.kind = CAND_ONE_BYTE;
      scan_cand.fanout_rec = group_rec[position];
      scan_cand.fanout_cnt = group_cnt[position];
      scan_cand.lit_len = LIT_LEN_W'(1);
      scan_cand.len_mask = 3'b010;
    end else begin
      scan_cand.kind = CAND_PREFILTER;
      scan_cand.buckets = group_fire[position];
    end
  end

  // Register the next item, so the merge compares from flops and not through the serializer
  assign scan_load = group_valid && (!scan_valid_q || scan_take);
  assign group_pop = scan_load && last_item;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= '0;
      scan_valid_q <= 1'b0;
      scan_entry_q <= 1'b0;
    end else begin
      if (scan_load) begin
        served_q <= last_item ? '0 : (served_q | (ITEMS'(1) << next_item));
        scan_entry_q <= group.entry;
      end
      if (scan_load || scan_take) begin
        scan_valid_q <= scan_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_load) begin
      scan_item_q <= scan_cand;
    end
  end

  // Bounds of the verify entry in each source. With the item register empty the group head's
  // start bounds the scan, which is at or below its next item.
  assign entry = verify_entry;
  assign tag = entry_tag[verify_entry];
  assign scan_head = scan_valid_q && (scan_entry_q == entry);
  assign group_head = group_valid && (group.entry == entry);
  assign approx_head = approx_cand_valid && (approx_cand.tag == tag);

  always_comb begin
    scan_bound.open = !scan_head && !group_head && scan_done_q[entry];
    scan_bound.pos = scan_pos_q[entry];
    if (scan_head) begin
      scan_bound.pos = {1'b0, scan_item_q.pos};
    end else if (group_head) begin
      scan_bound.pos = {1'b0, group.pos};
    end

    approx_bound.open = 1'b0;
    approx_bound.pos = scan_from_q[entry];
    early_bound.open = 1'b0;
    early_bound.pos = scan_from_q[entry];
    if (approx_head) begin
      approx_bound.pos = {1'b0, approx_cand.pos};
      early_bound.pos = {1'b0, approx_cand.pos};
    end else if (approx_done_q[entry]) begin
      approx_bound.open = 1'b1;
      early_bound.open = 1'b1;
    end else if (approx_seen_q[entry]) begin
      if ((approx_watermark.tag == tag) && (approx_watermark.pos > scan_from_q[entry])) begin
        approx_bound.pos = approx_watermark.pos;
      end
      if ((approx_early_watermark.tag == tag) &&
          (approx_early_watermark.pos > scan_from_q[entry])) begin
        early_bound.pos = approx_early_watermark.pos;
      end
    end

    out_bound.open = !(cand_valid && (cand_entry_q == entry));
    out_bound.pos  = {1'b0, cand.pos};
  end

  // Send the lowest item that no source can still undercut
  assign scan_go = verify_active && scan_head &&
                   (approx_bound.open || ({1'b0, scan_item_q.pos} <= approx_bound.pos));
  assign approx_go = verify_active && approx_head &&
                     (scan_bound.open || ({1'b0, approx_cand.pos} <= scan_bound.pos));
  assign take_scan = scan_go && (!approx_go || (scan_item_q.pos <= approx_cand.pos));
  assign load = (!cand_valid || cand_ready) && (scan_go || approx_go);
  assign scan_take = load && take_scan;
  assign approx_cand_ready = load && !take_scan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand <= '0;
      cand_entry_q <= 1'b0;
    end else begin
      if (!cand_valid || cand_ready) begin
        cand_valid <= load;
      end
      if (load) begin
        cand <= take_scan ? scan_item_q : approx_cand;
        cand_entry_q <= entry;
      end
    end
  end

  // Mark below the lowest bound, the job's end once every source is done. The matcher's early
  // mark serves here only, which keeps its hit test off the merge and the matcher's serializer.
  always_comb begin
    mark = scan_bound.pos;
    if (scan_bound.open || (!early_bound.open && (early_bound.pos < mark))) begin
      mark = early_bound.pos;
    end
    if (!out_bound.open && (out_bound.pos < mark)) begin
      mark = out_bound.pos;
    end
    finished = scan_bound.open && approx_bound.open && out_bound.open;
    if (finished) begin
      mark = scan_pos_q[entry];
    end
  end

  // A new job starts its mark afresh, even in the entry the mark last followed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark <= '0;
      mark_entry_q <= 1'b0;
      mark_fresh_q <= '0;
    end else begin
      if (start_valid) begin
        mark_fresh_q[start_entry] <= 1'b1;
      end
      if (verify_active) begin
        mark_entry_q  <= entry;
        watermark.tag <= tag;
        if ((mark_entry_q != entry) || mark_fresh_q[entry] || (mark > watermark.pos)) begin
          watermark.pos <= mark;
        end
        if (!(start_valid && (start_entry == entry))) begin
          mark_fresh_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Per-entry progress of each source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_pos_q <= '0;
      scan_done_q <= '0;
      scan_from_q <= '0;
      approx_seen_q <= '0;
      approx_fed_q <= '0;
      approx_scan_q <= '0;
      approx_later_q <= '0;
      approx_done_q <= '0;
      entry_done_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (start_valid && (start_entry == index[0])) begin
          scan_pos_q[index] <= start_scan_from;
          scan_from_q[index] <= start_scan_from;
          scan_done_q[index] <= 1'b0;
          approx_seen_q[index] <= 1'b0;
          approx_fed_q[index] <= 1'b0;
          approx_scan_q[index] <= 1'b0;
          approx_later_q[index] <= 1'b0;
          approx_done_q[index] <= 1'b0;
          entry_done_q[index] <= 1'b0;
        end else begin
          if (progress_valid && (progress_entry == index[0])) begin
            if (progress_end > scan_pos_q[index]) begin
              scan_pos_q[index] <= progress_end;
            end
            if (progress_last) begin
              scan_done_q[index] <= 1'b1;
            end
          end
          if (approx_take_valid && (approx_take_entry == index[0])) begin
            approx_seen_q[index] <= 1'b1;
            if (approx_take_scan) begin
              approx_scan_q[index] <= 1'b1;
            end
            if (approx_take_last) begin
              approx_fed_q[index] <= 1'b1;
            end
          end
          if (approx_take_valid && (approx_take_entry != index[0]) && approx_fed_q[index]) begin
            approx_later_q[index] <= 1'b1;
          end
          // The matcher has reported past the job's end or moved to a later job
          if (approx_fed_q[index] && scan_done_q[index] &&
              (!approx_scan_q[index] ||
               ((approx_watermark.tag == entry_tag[index]) &&
                (approx_watermark.pos >= scan_pos_q[index])) ||
               (approx_later_q[index] && (approx_watermark.tag != entry_tag[index])))) begin
            approx_done_q[index] <= 1'b1;
          end
          if (verify_active && (entry == index[0]) && finished) begin
            entry_done_q[index] <= 1'b1;
          end
        end
      end
    end
  end

  assign entry_done = entry_done_q;
  assign merge_busy = group_valid || scan_valid_q || cand_valid;

endmodule
