// AXI manager port

module ppk_axi_mgr
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic         [RD_CLIENTS-1:0] client_axi_rd_req_valid,
    output logic         [RD_CLIENTS-1:0] axi_client_rd_req_ready,
    input  ppk_rd_req_t  [RD_CLIENTS-1:0] client_axi_rd_req,
    output logic         [RD_CLIENTS-1:0] axi_client_rd_resp_valid,
    input  logic         [RD_CLIENTS-1:0] client_axi_rd_resp_ready,
    output ppk_rd_resp_t                  axi_client_rd_resp,

    // Write clients
    input  logic           [WR_CLIENTS-1:0] client_axi_wr_req_valid,
    output logic           [WR_CLIENTS-1:0] axi_client_wr_req_ready,
    input  ppk_wr_req_t    [WR_CLIENTS-1:0] client_axi_wr_req,
    input  logic           [WR_CLIENTS-1:0] client_axi_wr_data_valid,
    output logic           [WR_CLIENTS-1:0] axi_client_wr_data_ready,
    input  ppk_wr_data_t   [WR_CLIENTS-1:0] client_axi_wr_data,
    output logic           [WR_CLIENTS-1:0] axi_client_wr_resp_valid,
    input  logic           [WR_CLIENTS-1:0] client_axi_wr_resp_ready,
    output ppk_wr_resp_t                    axi_client_wr_resp,
    output logic                            axi_csr_idle,
    output ppk_chan_beat_t                  axi_csr_chan_beat,

    // Memory port
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast
);

  localparam int unsigned CLIENT_W = AXI_ID_W - CLIENT_TAG_W;
  localparam int unsigned WR_CLIENT_W = (WR_CLIENTS > 1) ? $clog2(WR_CLIENTS) : 1;
  localparam int unsigned WR_REQ_DEPTH = 4;
  localparam int unsigned WR_DATA_DEPTH = 16;
  localparam int unsigned WR_ORDER_DEPTH = 8;
  localparam int unsigned BURSTS_W = 5;
  localparam int unsigned OUTSTANDING_W = 8;
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    ppk_rd_resp_t        resp;
  } ppk_axi_rd_beat_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    ppk_wr_resp_t        resp;
  } ppk_axi_wr_beat_t;

  typedef logic [CLIENT_W-1:0] client_index_t;
  typedef logic [WR_CLIENT_W-1:0] wr_client_index_t;

  // Read request side
  logic             [              RD_CLIENTS-1:0]                              rd_req_pending;
  logic             [              RD_CLIENTS-1:0]                              rd_req_take;
  ppk_rd_req_t      [              RD_CLIENTS-1:0]                              rd_req_head;
  logic             [              RD_CLIENTS-1:0]                              rd_grant;
  logic             [              RD_CLIENTS-1:0]                              rd_request;
  logic                                                                         rd_first_pending;
  logic                                                                         ar_free;
  logic                                                                         ar_load;
  ppk_rd_req_t                                                                  ar_winner;
  client_index_t                                                                ar_winner_client;

  logic                                                                         arvalid_q;
  logic             [                AXI_ID_W-1:0]                              arid_q;
  logic             [              AXI_ADDR_W-1:0]                              araddr_q;
  logic             [                         7:0]                              arlen_q;

  // Read response side
  logic                                                                         r_in_ready;
  logic                                                                         r_out_valid;
  logic                                                                         r_out_ready;
  ppk_axi_rd_beat_t                                                             r_in_beat;
  ppk_axi_rd_beat_t                                                             r_out_beat;
  logic             [           OUTSTANDING_W-1:0]                              rd_outstanding_q;
  logic                                                                         ar_fire;
  logic                                                                         r_last_fire;

  // Write side
  logic             [              WR_CLIENTS-1:0]                              wr_req_out_valid;
  logic             [              WR_CLIENTS-1:0]                              wr_req_take;
  ppk_wr_req_t      [              WR_CLIENTS-1:0]                              wr_req_head;
  logic             [              WR_CLIENTS-1:0]                              wr_data_push;
  logic             [              WR_CLIENTS-1:0]                              wr_data_out_valid;
  logic             [              WR_CLIENTS-1:0]                              wr_data_pop;
  ppk_wr_data_t     [              WR_CLIENTS-1:0]                              wr_data_head;
  logic             [              WR_CLIENTS-1:0][               BURSTS_W-1:0] wr_bursts_q;
  logic             [              WR_CLIENTS-1:0]                              wr_eligible;
  logic             [              WR_CLIENTS-1:0]                              wr_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO levels are not needed, the burst counters gate the address
  logic             [              WR_CLIENTS-1:0][ $clog2(WR_REQ_DEPTH+1)-1:0] wr_req_count;
  logic             [              WR_CLIENTS-1:0][$clog2(WR_DATA_DEPTH+1)-1:0] wr_data_count;
  logic             [$clog2(WR_ORDER_DEPTH+1)-1:0]                              order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                         aw_free;
  logic                                                                         aw_load;
  ppk_wr_req_t                                                                  aw_winner;
  client_index_t                                                                aw_winner_client;

  logic                                                                         awvalid_q;
  logic             [                AXI_ID_W-1:0]                              awid_q;
  logic             [              AXI_ADDR_W-1:0]                              awaddr_q;
  logic             [                         7:0]                              awlen_q;

  logic                                                                         order_in_ready;
  logic                                                                         order_out_valid;
  logic                                                                         order_pop;
  wr_client_index_t                                                             order_head;
  wr_client_index_t                                                             aw_winner_index;

  logic                                                                         w_free;
  logic                                                                         w_load;
  ppk_wr_data_t                                                                 w_source;
  logic                                                                         wvalid_q;
  ppk_wr_data_t                                                                 w_q;
  wr_client_index_t                                                             w_client_q;
  logic                       [                                  RD_CLIENTS-1:0] chan_rd_beat;
  logic                       [                                  WR_CLIENTS-1:0] chan_wr_beat;
  ppk_chan_beat_t                                                               chan_beat_q;

  logic                                                                         b_in_ready;
  logic                                                                         b_out_valid;
  logic                                                                         b_out_ready;
  ppk_axi_wr_beat_t                                                             b_in_beat;
  ppk_axi_wr_beat_t                                                             b_out_beat;
  logic             [           OUTSTANDING_W-1:0]                              wr_outstanding_q;
  logic                                                                         aw_fire;
  logic                                                                         b_fire;

  // Register each read client request
  for (genvar client = 0; client < RD_CLIENTS; client++) begin : g_rd_client
    ppk_skid #(
        .WIDTH($bits(ppk_rd_req_t))
    ) u_rd_req_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (client_axi_rd_req_valid[client]),
        .in_ready (axi_client_rd_req_ready[client]),
        .in_data  (client_axi_rd_req[client]),
        .out_valid(rd_req_pending[client]),
        .out_ready(rd_req_take[client]),
        .out_data (rd_req_head[client])
    );
  end

  // Grant the first burst of a context fill ahead of the others, since the lane's job
  // waits for its header and tail. At most one such burst per fill slot is pending.
  assign rd_first_pending = rd_req_pending[RD_CTX] &&
                            ((rd_req_head[RD_CTX].tag & CTX_TAG_FIRST) != '0);
  assign rd_request = rd_first_pending ? RD_CLIENTS'(1) << RD_CTX : rd_req_pending;

  // Arbitrate reads
  ppk_rr_arb #(
      .N(RD_CLIENTS)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rd_request),
      .advance(ar_free),
      .grant  (rd_grant)
  );

  assign ar_free = !arvalid_q || m_axi_arready;
  assign ar_load = ar_free && (rd_req_pending != '0);
  assign rd_req_take = rd_grant & {RD_CLIENTS{ar_free}};

  always_comb begin
    ar_winner = '0;
    ar_winner_client = '0;
    for (int client = 0; client < RD_CLIENTS; client++) begin
      if (rd_grant[client]) begin
        ar_winner = ar_winner | rd_req_head[client];
        ar_winner_client = ar_winner_client | client_index_t'(client);
      end
    end
  end

  // Hold the read address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_free) begin
      arvalid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid_q   <= {ar_winner_client, ar_winner.tag};
      araddr_q <= ar_winner.addr;
      arlen_q  <= ar_winner.len;
    end
  end

  assign m_axi_arvalid = arvalid_q;
  assign m_axi_arid = arid_q;
  assign m_axi_araddr = araddr_q;
  assign m_axi_arlen = arlen_q;
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;

  // Register read data and route it by ID
  assign r_in_beat.client = m_axi_rid[AXI_ID_W-1:CLIENT_TAG_W];
  assign r_in_beat.resp.data = m_axi_rdata;
  assign r_in_beat.resp.resp = m_axi_rresp;
  assign r_in_beat.resp.last = m_axi_rlast;
  assign r_in_beat.resp.tag = m_axi_rid[CLIENT_TAG_W-1:0];

  ppk_skid #(
      .WIDTH($bits(ppk_axi_rd_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (r_in_ready),
      .in_data  (r_in_beat),
      .out_valid(r_out_valid),
      .out_ready(r_out_ready),
      .out_data (r_out_beat)
  );

  // Keep ready low in reset, the skid reports free space there
  assign m_axi_rready = r_in_ready && rst_n;
  assign axi_client_rd_resp = r_out_beat.resp;
  assign r_out_ready = client_axi_rd_resp_ready[r_out_beat.client];

  always_comb begin
    axi_client_rd_resp_valid = '0;
    axi_client_rd_resp_valid[r_out_beat.client] = r_out_valid;
  end

  // Count outstanding reads
  assign ar_fire = arvalid_q && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding_q <= '0;
    end else if (ar_fire != r_last_fire) begin
      rd_outstanding_q <= ar_fire ? rd_outstanding_q + 1'b1 : rd_outstanding_q - 1'b1;
    end
  end

  // Buffer each write client's requests and beats
  for (genvar client = 0; client < WR_CLIENTS; client++) begin : g_wr_client
    logic burst_done;

    ppk_fifo #(
        .WIDTH($bits(ppk_wr_req_t)),
        .DEPTH(WR_REQ_DEPTH)
    ) u_wr_req_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (client_axi_wr_req_valid[client]),
        .in_ready (axi_client_wr_req_ready[client]),
        .in_data  (client_axi_wr_req[client]),
        .out_valid(wr_req_out_valid[client]),
        .out_ready(wr_req_take[client]),
        .out_data (wr_req_head[client]),
        .count    (wr_req_count[client])
    );

    ppk_fifo #(
        .WIDTH($bits(ppk_wr_data_t)),
        .DEPTH(WR_DATA_DEPTH)
    ) u_wr_data_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (client_axi_wr_data_valid[client]),
        .in_ready (axi_client_wr_data_ready[client]),
        .in_data  (client_axi_wr_data[client]),
        .out_valid(wr_data_out_valid[client]),
        .out_ready(wr_data_pop[client]),
        .out_data (wr_data_head[client]),
        .count    (wr_data_count[client])
    );

    // Count bursts whose beats are all buffered
    assign wr_data_push[client] = client_axi_wr_data_valid[client] &&
                                  axi_client_wr_data_ready[client];
    assign burst_done = wr_data_push[client] && client_axi_wr_data[client].last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_bursts_q[client] <= '0;
      end else if (burst_done != wr_req_take[client]) begin
        wr_bursts_q[client] <= burst_done ? wr_bursts_q[client] + 1'b1 : wr_bursts_q[client] - 1'b1;
      end
    end

    assign wr_eligible[client] = wr_req_out_valid[client] && (wr_bursts_q[client] != '0);
  end

  // Arbitrate complete bursts
  ppk_rr_arb #(
      .N(WR_CLIENTS)
  ) u_wr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(wr_eligible),
      .advance(aw_load),
      .grant  (wr_grant)
  );

  assign aw_free = !awvalid_q || m_axi_awready;
  assign aw_load = aw_free && order_in_ready && (wr_eligible != '0);
  assign wr_req_take = wr_grant & {WR_CLIENTS{aw_load}};

  always_comb begin
    aw_winner = '0;
    aw_winner_index = '0;
    for (int client = 0; client < WR_CLIENTS; client++) begin
      if (wr_grant[client]) begin
        aw_winner = aw_winner | wr_req_head[client];
        aw_winner_index = aw_winner_index | wr_client_index_t'(client);
      end
    end
    aw_winner_client = client_index_t'(aw_winner_index);
  end

  // Hold the write address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_free) begin
      awvalid_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awid_q   <= {aw_winner_client, aw_winner.tag};
      awaddr_q <= aw_winner.addr;
      awlen_q  <= aw_winner.len;
    end
  end

  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awid = awid_q;
  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awlen = awlen_q;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;

  // Keep the order of issued bursts for the data channel
  ppk_fifo #(
      .WIDTH(WR_CLIENT_W),
      .DEPTH(WR_ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (order_in_ready),
      .in_data  (aw_winner_index),
      .out_valid(order_out_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // Send beats in address order
  assign w_free = !wvalid_q || m_axi_wready;
  assign w_source = wr_data_head[order_head];
  assign w_load = w_free && order_out_valid && wr_data_out_valid[order_head];
  assign order_pop = w_load && w_source.last;

  always_comb begin
    wr_data_pop = '0;
    wr_data_pop[order_head] = w_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (w_free) begin
      wvalid_q <= w_load;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_q <= w_source;
      w_client_q <= order_head;
    end
  end

  assign m_axi_wvalid = wvalid_q;
  assign m_axi_wdata = w_q.data;
  assign m_axi_wstrb = w_q.strb;
  assign m_axi_wlast = w_q.last;

  // Register write responses and route them by ID
  assign b_in_beat.client = m_axi_bid[AXI_ID_W-1:CLIENT_TAG_W];
  assign b_in_beat.resp.resp = m_axi_bresp;
  assign b_in_beat.resp.tag = m_axi_bid[CLIENT_TAG_W-1:0];

  ppk_skid #(
      .WIDTH($bits(ppk_axi_wr_beat_t))
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (b_in_ready),
      .in_data  (b_in_beat),
      .out_valid(b_out_valid),
      .out_ready(b_out_ready),
      .out_data (b_out_beat)
  );

  assign m_axi_bready = b_in_ready && rst_n;
  assign axi_client_wr_resp = b_out_beat.resp;
  assign b_out_ready = client_axi_wr_resp_ready[b_out_beat.client[WR_CLIENT_W-1:0]];

  always_comb begin
    axi_client_wr_resp_valid = '0;
    axi_client_wr_resp_valid[b_out_beat.client[WR_CLIENT_W-1:0]] = b_out_valid;
  end

  // Count outstanding writes
  assign aw_fire = awvalid_q && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_outstanding_q <= '0;
    end else if (aw_fire != b_fire) begin
      wr_outstanding_q <= aw_fire ? wr_outstanding_q + 1'b1 : wr_outstanding_q - 1'b1;
    end
  end

  // Mark accepted data beats by client
  always_comb begin
    for (int client = 0; client < RD_CLIENTS; client++) begin
      chan_rd_beat[client] = m_axi_rvalid && m_axi_rready &&
                             (r_in_beat.client == client_index_t'(client));
    end
    for (int client = 0; client < WR_CLIENTS; client++) begin
      chan_wr_beat[client] = m_axi_wvalid && m_axi_wready &&
                             (w_client_q == wr_client_index_t'(client));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_beat_q <= '0;
    end else begin
      chan_beat_q.rd <= chan_rd_beat;
      chan_beat_q.wr <= chan_wr_beat;
    end
  end

  assign axi_csr_chan_beat = chan_beat_q;

  // Report idle
  always_comb begin
    axi_csr_idle = !arvalid_q && !r_out_valid && (rd_outstanding_q == '0) && !awvalid_q &&
                   !wvalid_q && !order_out_valid && !b_out_valid &&
                   (wr_outstanding_q == '0) && (rd_req_pending == '0);
    for (int client = 0; client < WR_CLIENTS; client++) begin
      axi_csr_idle = axi_csr_idle && !wr_req_out_valid[client] && !wr_data_out_valid[client];
    end
  end

endmodule
