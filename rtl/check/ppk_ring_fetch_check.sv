// Ring fetch checker

module ppk_ring_fetch_check
  import ppk_pkg::*;
#(
    parameter int unsigned CREDIT_W = 4,
    parameter int unsigned OPEN_W   = 5,
    parameter int unsigned ADDR_W   = 7
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          ring_axi_rd_req_valid,
    input logic                                          axi_ring_rd_req_ready,
    input ppk_rd_req_t                                   ring_axi_rd_req,
    input logic                                          ring_dispatch_desc_valid,
    input logic                                          dispatch_ring_desc_ready,
    input ppk_job_t                                      ring_dispatch_desc,
    input ppk_slot_ref_t                                 ring_rsm_ref_inc,
    input ppk_jring_cfg_t [     RINGS-1:0]               csr_ring_jring_cfg,
    input logic                                          sel_valid_q,
    input logic           [    RING_W-1:0]               sel_ring_q,
    input logic           [AXI_ADDR_W-1:0]               sel_base_q,
    input logic           [     RINGS-1:0][CREDIT_W-1:0] credit_q,
    input logic           [     RINGS-1:0]               drain_q,
    input logic           [     RINGS-1:0]               stopped_q,
    input logic           [    OPEN_W-1:0]               open_q,
    input logic                                          burst_push,
    input logic                                          burst_valid,
    input logic                                          axi_ring_rd_resp_valid,
    input logic           [    ADDR_W-1:0]               write_addr,
    input logic                                          write_even_q,
    input logic                                          write_odd_q,
    input logic           [    ADDR_W-1:0]               write_addr_q,
    input logic                                          burst_push_q,
    input logic                                          read_issue,
    input logic           [    ADDR_W-1:0]               read_addr
);

  ppk_handshake_check #(
      .WIDTH($bits(ppk_rd_req_t))
  ) u_req_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ring_axi_rd_req_valid),
      .ready(axi_ring_rd_req_ready),
      .data (ring_axi_rd_req)
  );

  ppk_handshake_check #(
      .WIDTH($bits(ppk_job_t))
  ) u_desc_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ring_dispatch_desc_valid),
      .ready(dispatch_ring_desc_ready),
      .data (ring_dispatch_desc)
  );

  // Bursts never cross 256 bytes and stay within four descriptors
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_axi_rd_req_valid |-> ((ring_axi_rd_req.len < 8'd8) && ring_axi_rd_req.len[0] &&
                               (ring_axi_rd_req.addr[7:0] + {ring_axi_rd_req.len[2:0], 5'd0} <
                                9'd256)))
  else $error("descriptor burst too long or crossing 256 bytes");

  assert property (@(posedge clk) disable iff (!rst_n) open_q <= OPEN_W'(16))
  else $error("too many bursts open");

  // A ring's base holds from its selection until the request is formed
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid_q |-> (sel_base_q == csr_ring_jring_cfg[sel_ring_q].base))
  else $error("ring %0d base written while a fetch was selected", sel_ring_q);

  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> (open_q != '0))
  else $error("burst completed with none open");

  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> (open_q != '0))
  else $error("burst queued with none open");

  // A buffer read never meets a write of its entry, which would return old data
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_issue && (write_even_q || write_odd_q)) |-> (read_addr != write_addr_q))
  else $error("buffer entry %0h read in the cycle it is written", read_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
    (read_issue && axi_ring_rd_resp_valid) |-> (read_addr != write_addr))
  else $error("buffer entry %0h read as a beat for it arrives", read_addr);

  // A burst enters the queue with the write of its last beat
  assert property (@(posedge clk) disable iff (!rst_n) burst_push_q |-> write_odd_q)
  else $error("burst queued without its last beat written");

  // A reference comes only with a passing descriptor
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_rsm_ref_inc.valid |=> (ring_dispatch_desc_valid && !ring_dispatch_desc.malformed &&
                                (ring_dispatch_desc.slot == $past(
      ring_rsm_ref_inc.slot
  ))))
  else $error("slot reference without a passing descriptor");

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n) credit_q[ring] <= CREDIT_W'(WINDOW))
    else $error("ring %0d window credits above the window size", ring);

    assert property (@(posedge clk) disable iff (!rst_n) $rose(drain_q[ring]) |-> stopped_q[ring])
    else $error("ring %0d draining without a stop", ring);
  end

endmodule
