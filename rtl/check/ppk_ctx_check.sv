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
    input logic          [ENTRIES-1:0]             filling,
    input logic          [  LANES-1:0]             save_write,
    input logic          [  LANES-1:0][ENTRY_W-1:0] save_entry,
    input logic                                    commit_apply,
    input logic          [ENTRY_W-1:0]             commit_entry,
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

  logic duplicate;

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

  // Keep saves off an entry until its fill has ended
  for (genvar lane = 0; lane < LANES; lane++) begin : g_save
    assert property (@(posedge clk) disable iff (!rst_n)
      save_write[lane] |-> !filling[save_entry[lane]])
    else $error("lane %0d saved into entry %0d while it fills", lane, save_entry[lane]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> !filling[commit_entry])
  else $error("save committed to entry %0d while it fills", commit_entry);

  // Fill data names a busy slot on one of its two tags
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_resp_valid |-> ((fill_resp_tag & ~(CTX_TAG_FIRST | CLIENT_TAG_W'(CTX_FILL_SLOTS - 1))) == '0) &&
                        fill_slot_busy[fill_resp_tag[$clog2(CTX_FILL_SLOTS)-1:0]])
  else $error("fill data on tag %0d, which no busy slot uses", fill_resp_tag);

  // Fills are never refused a bank
  assert property (@(posedge clk) disable iff (!rst_n) fill_bank_valid |-> fill_bank_grant)
  else $error("fill write refused by a bank");

endmodule
