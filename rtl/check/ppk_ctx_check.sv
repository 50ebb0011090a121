// Context manager checker

module ppk_ctx_check
  import ppk_pkg::*;
#(
    parameter  int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic          [ENTRIES-1:0]             present,
    input logic          [ENTRIES-1:0][FLOW_W-1:0] flow,
    input logic          [ENTRIES-1:0]             pinned,
    input logic          [ENTRIES-1:0]             dirty,
    input logic          [ENTRIES-1:0]             wb_busy,
    input logic          [ENTRIES-1:0]             wb_failed,
    input logic                                    refuse_fire,
    input logic                                    alloc_fire,
    input logic          [ENTRY_W-1:0]             alloc_entry,
    input logic                                    fill_bank_valid,
    input logic                                    fill_bank_grant,
    input logic          [ENTRY_W-1:0]             fill_bank_entry,
    input logic          [ENTRIES-1:0]             filling,
    input logic          [  LANES-1:0]             save_write,
    input logic          [  LANES-1:0][ENTRY_W-1:0] save_entry,
    input logic          [  LANES-1:0]             save_mute,
    input logic          [  LANES-1:0][ENTRY_W-1:0] save_mute_entry,
    input logic                                    commit_apply,
    input logic                                    commit_fire,
    input logic                                    mark_fire,
    input logic                                    release_valid,
    input logic          [ENTRIES-1:0]             release_wait,
    input logic          [ENTRY_W-1:0]             commit_entry,
    input ppk_save_kind_e                          commit_kind,
    input logic          [CTX_FILL_SLOTS-1:0]      fill_slot_muted,
    input logic          [CTX_FILL_SLOTS-1:0][ENTRY_W-1:0] fill_slot_entry,
    input logic                                    fill_resp_valid,
    input logic          [CLIENT_TAG_W-1:0]        fill_resp_tag,
    input logic          [CTX_FILL_SLOTS-1:0]      fill_slot_busy,
    input logic          [  LANES-1:0]             load_valid,
    input logic          [  LANES-1:0]             load_ready,
    input ppk_ctx_beat_t [  LANES-1:0]             load,
    input logic                                    rd_req_valid,
    input logic                                    rd_req_ready,
    input ppk_rd_req_t                             rd_req,
    input logic                                    wr_req_valid,
    input logic                                    wr_req_ready,
    input ppk_wr_req_t                             wr_req,
    input logic                                    wr_data_valid,
    input logic                                    wr_data_ready,
    input ppk_wr_data_t                            wr_data
);

  logic               duplicate;
  logic [ENTRIES-1:0] saved_q;
  logic [ENTRIES-1:0] rewritten_q;

  ppk_handshake_check #(
      .WIDTH($bits(ppk_rd_req_t))
  ) u_rd_req_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_req_valid),
      .ready(rd_req_ready),
      .data (rd_req)
  );

  ppk_handshake_check #(
      .WIDTH($bits(ppk_wr_req_t))
  ) u_wr_req_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wr_req_valid),
      .ready(wr_req_ready),
      .data (wr_req)
  );

  ppk_handshake_check #(
      .WIDTH($bits(ppk_wr_data_t))
  ) u_wr_data_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wr_data_valid),
      .ready(wr_data_ready),
      .data (wr_data)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ppk_handshake_check #(
        .WIDTH($bits(ppk_ctx_beat_t))
    ) u_load_check (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(load_valid[lane]),
        .ready(load_ready[lane]),
        .data (load[lane])
    );
  end

  // Find two present entries with one flow
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (present[first] && present[second] && (flow[first] == flow[second])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two cache entries hold one flow");

  // Evict only unpinned, clean entries
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_fire |-> !pinned[alloc_entry] && !dirty[alloc_entry] && !wb_busy[alloc_entry])
  else $error("entry %0d evicted while pinned, dirty or under write-back", alloc_entry);

  // A pinned entry keeps its flow; a failed fill may release it as it unpins
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) pinned[entry] |=> $stable(flow[entry]))
    else $error("pinned entry %0d lost its flow", entry);
  end

  // Keep a failed entry dirty until a write-back succeeds
  assert property (@(posedge clk) disable iff (!rst_n) (wb_failed & ~(dirty | wb_busy)) == '0)
  else $error("entry marked as failing its write-back while clean");

  // Refuse a miss only when no entry can ever become a victim
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse_fire |-> ((pinned | (wb_failed & (dirty | wb_busy))) == '1))
  else $error("miss refused while an entry could still be evicted");

  // Note the entries that a save has written, or a write or drop has taken over, since
  // their allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_q <= '0;
      rewritten_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (save_write[lane]) begin
          saved_q[save_entry[lane]] <= 1'b1;
        end
        if (save_mute[lane]) begin
          rewritten_q[save_mute_entry[lane]] <= 1'b1;
        end
      end
      if (alloc_fire) begin
        saved_q[alloc_entry] <= 1'b0;
        rewritten_q[alloc_entry] <= 1'b0;
      end
    end
  end

  // Never let fill data reach an entry after a save wrote it
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_bank_valid |-> !saved_q[fill_bank_entry])
  else $error("fill wrote entry %0d after its save", fill_bank_entry);

  // Mute a fill only for its own entry's write or drop
  for (genvar slot = 0; slot < CTX_FILL_SLOTS; slot++) begin : g_mute
    assert property (@(posedge clk) disable iff (!rst_n)
      (fill_slot_muted[slot] && fill_slot_busy[slot]) |-> rewritten_q[fill_slot_entry[slot]])
    else $error("fill slot %0d muted without a save of entry %0d", slot, fill_slot_entry[slot]);
  end

  // Commit a discard only after the fill, whose error decides the drop
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_apply && filling[commit_entry]) |-> (commit_kind != SAVE_DISCARD))
  else $error("discard committed to entry %0d while it fills", commit_entry);

  // Give a late header's release the decrement port to itself
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> !commit_fire && !mark_fire)
  else $error("release of a late header shares the decrement port");

  // Wait for a release only while the entry still fills, so its header still lands
  assert property (@(posedge clk) disable iff (!rst_n) (release_wait & ~filling) == '0)
  else $error("entry waits for a header release after its fill ended");

  // Fill data names a busy slot on one of its two tags
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_resp_valid |-> ((fill_resp_tag & ~(CTX_TAG_FIRST | CLIENT_TAG_W'(CTX_FILL_SLOTS - 1))) == '0) &&
                        fill_slot_busy[fill_resp_tag[$clog2(CTX_FILL_SLOTS)-1:0]])
  else $error("fill data on tag %0d, which no busy slot uses", fill_resp_tag);

  // Fills are never refused a bank
  assert property (@(posedge clk) disable iff (!rst_n) fill_bank_valid |-> fill_bank_grant)
  else $error("fill write refused by a bank");

endmodule
