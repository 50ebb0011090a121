// Client-level memory for the context manager testbench

module ctx_memory
  import ppk_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] BASE  = 64'h0000_0001_0000_0000,
    parameter int                    FLOWS = 256
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         rd_req_valid,
    output logic         rd_req_ready,
    input  ppk_rd_req_t  rd_req,
    output logic         rd_resp_valid,
    input  logic         rd_resp_ready,
    output ppk_rd_resp_t rd_resp,
    input  logic         wr_req_valid,
    output logic         wr_req_ready,
    input  ppk_wr_req_t  wr_req,
    input  logic         wr_data_valid,
    output logic         wr_data_ready,
    input  ppk_wr_data_t wr_data,
    output logic         wr_resp_valid,
    input  logic         wr_resp_ready,
    output ppk_wr_resp_t wr_resp
);

  localparam int WORDS = FLOWS * CTX_BEATS;
  localparam int PENDING = 32;
  localparam int BURST_MAX = 8;
  localparam int DATA_SLOTS = 64;
  localparam int REQ_SLOTS = 16;

  // Contents and knobs, set by the testbench
  logic         [    WORD_W-1:0] mem               [     WORDS];
  int                            read_latency_min;
  int                            read_latency_max;
  int                            write_latency_min;
  int                            write_latency_max;
  int                            ready_percent;
  bit                            read_error        [     FLOWS];
  bit                            read_error_seen   [     FLOWS];
  int                            write_error_count [     FLOWS];
  int                            read_error_beat   [     FLOWS];
  int                            write_error_burst [     FLOWS];
  bit                            fail_all_writes;
  int                            write_errors_sent;
  int                            read_errors_sent;
  int                            read_bursts_sent  [     FLOWS];
  int                            protocol_errors;
  longint                        cycle;

  // Read bursts waiting for their data to return
  bit                            rb_valid          [   PENDING];
  int                            rb_tag            [   PENDING];
  longint                        rb_seq            [   PENDING];
  longint                        rb_time           [   PENDING];
  int                            rb_len            [   PENDING];
  int                            rb_beat           [   PENDING];
  int                            rb_flow           [   PENDING];
  int                            rb_burst          [   PENDING];
  logic         [    WORD_W-1:0] rb_data           [   PENDING] [BURST_MAX];
  longint                        read_seq;

  // Write requests, beats and bursts waiting for their response
  ppk_wr_req_t                   wq_req            [ REQ_SLOTS];
  int                            wq_head;
  int                            wq_tail;
  ppk_wr_data_t                  wd_beat           [DATA_SLOTS];
  int                            wd_head;
  int                            wd_tail;
  bit                            wb_valid          [   PENDING];
  int                            wb_tag            [   PENDING];
  longint                        wb_seq            [   PENDING];
  longint                        wb_time           [   PENDING];
  logic         [AXI_ADDR_W-1:0] wb_addr           [   PENDING];
  int                            wb_len            [   PENDING];
  logic         [    WORD_W-1:0] wb_data           [   PENDING] [BURST_MAX];
  longint                        write_seq;

  initial begin
    read_latency_min = 20;
    read_latency_max = 120;
    write_latency_min = 10;
    write_latency_max = 200;
    ready_percent = 80;
    write_errors_sent = 0;
    read_errors_sent = 0;
    protocol_errors = 0;
    fail_all_writes = 1'b0;
    for (int flow = 0; flow < FLOWS; flow ++) begin
      read_error[flow] = 1'b0;
      read_error_seen[flow] = 1'b0;
      write_error_count[flow] = 0;
      read_error_beat[flow] = BURST_MAX + 3;
      read_bursts_sent[flow] = 0;
      write_error_burst[flow] = 0;
    end
    for (int word = 0; word < WORDS; word++) begin
      mem[word] = '0;
    end
  end

  function automatic int word_of(input logic [AXI_ADDR_W-1:0] addr);
    return int'((addr - BASE) >> 5);
  endfunction

  function automatic bit burst_ok(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len);
    logic [AXI_ADDR_W-1:0] offset;
    offset = addr - BASE;
    return (addr >= BASE) && (offset < AXI_ADDR_W'(WORDS * WORD_BYTES)) && (addr[4:0] == '0) &&
           ((int'(addr[7:0]) + (int'(len) + 1) * WORD_BYTES) <= 256);
  endfunction

  function automatic int free_read_slot();
    for (int slot = 0; slot < PENDING; slot++) begin
      if (!rb_valid[slot]) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic int free_write_slot();
    for (int slot = 0; slot < PENDING; slot++) begin
      if (!wb_valid[slot]) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // Oldest ready burst of a randomly chosen tag, -1 when none is due
  function automatic int pick_read();
    int     choice;
    int     count;
    longint oldest;
    choice = -1;
    count  = 0;
    for (int slot = 0; slot < PENDING; slot++) begin
      if (rb_valid[slot] && (rb_time[slot] <= cycle)) begin
        oldest = rb_seq[slot];
        for (int other = 0; other < PENDING; other++) begin
          if (rb_valid[other] && (rb_tag[other] == rb_tag[slot]) && (rb_seq[other] < oldest)) begin
            oldest = rb_seq[other];
          end
        end
        if (oldest == rb_seq[slot]) begin
          count++;
          if (($urandom % count) == 0) begin
            choice = slot;
          end
        end
      end
    end
    return choice;
  endfunction

  function automatic int pick_write();
    int     choice;
    int     count;
    longint oldest;
    choice = -1;
    count  = 0;
    for (int slot = 0; slot < PENDING; slot++) begin
      if (wb_valid[slot] && (wb_time[slot] <= cycle)) begin
        oldest = wb_seq[slot];
        for (int other = 0; other < PENDING; other++) begin
          if (wb_valid[other] && (wb_tag[other] == wb_tag[slot]) && (wb_seq[other] < oldest)) begin
            oldest = wb_seq[other];
          end
        end
        if (oldest == wb_seq[slot]) begin
          count++;
          if (($urandom % count) == 0) begin
            choice = slot;
          end
        end
      end
    end
    return choice;
  endfunction

  function automatic longint due(input int low, input int high);
    return cycle + longint'(low) + longint'($urandom % (high - low + 1));
  endfunction

  // Take read requests and sample memory at once, the latest write not yet answered stays out
  always @(posedge clk or negedge rst_n) begin
    int slot;
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_resp_valid <= 1'b0;
      rd_resp <= '0;
      cycle <= 0;
      read_seq <= 0;
      for (int index = 0; index < PENDING; index++) begin
        rb_valid[index] = 1'b0;
      end
    end else begin
      cycle <= cycle + 1;
      if (rd_req_valid && rd_req_ready) begin
        slot = free_read_slot();
        if (!burst_ok(rd_req.addr, rd_req.len)) begin
          protocol_errors++;
          $display("ctx_memory: bad read burst addr %h len %0d", rd_req.addr, rd_req.len);
        end else begin
          rb_valid[slot] = 1'b1;
          rb_tag[slot]   = int'(rd_req.tag);
          rb_seq[slot]   = read_seq;
          rb_time[slot]  = due(read_latency_min, read_latency_max);
          rb_len[slot]   = int'(rd_req.len);
          rb_beat[slot]  = 0;
          rb_flow[slot]  = word_of(rd_req.addr) / CTX_BEATS;
          rb_burst[slot] = (word_of(rd_req.addr) % CTX_BEATS) / BURST_MAX;
          for (int beat = 0; beat <= int'(rd_req.len); beat++) begin
            rb_data[slot][beat] = mem[word_of(rd_req.addr)+beat];
          end
          read_seq <= read_seq + 1;
        end
      end
      rd_req_ready <= (free_read_slot() >= 0) && (($urandom % 100) < ready_percent);

      // Return beats, tags interleaved at random
      if (!rd_resp_valid || rd_resp_ready) begin
        slot = pick_read();
        rd_resp_valid <= 1'b0;
        if ((slot >= 0) && (($urandom % 100) < ready_percent)) begin
          rd_resp_valid <= 1'b1;
          rd_resp.data  <= rb_data[slot][rb_beat[slot]];
          rd_resp.tag   <= CLIENT_TAG_W'(rb_tag[slot]);
          rd_resp.last  <= (rb_beat[slot] == rb_len[slot]);
          rd_resp.resp  <= AXI_RESP_OKAY;
          if (read_error[rb_flow[slot]] &&
              (rb_burst[slot] * BURST_MAX + rb_beat[slot] == read_error_beat[rb_flow[slot]])) begin
            rd_resp.resp <= AXI_RESP_SLVERR;
            read_error_seen[rb_flow[slot]] = 1'b1;
            read_errors_sent++;
          end
          if (rb_beat[slot] == rb_len[slot]) begin
            rb_valid[slot] = 1'b0;
            read_bursts_sent[rb_flow[slot]]++;
          end
          rb_beat[slot] = rb_beat[slot] + 1;
        end
      end
    end
  end

  // Take write requests and beats, and answer each burst later
  always @(posedge clk or negedge rst_n) begin
    int                           slot;
    int                           flow;
    logic        [AXI_ADDR_W-1:0] offset;
    ppk_wr_req_t                  head_request;
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_resp_valid <= 1'b0;
      wr_resp <= '0;
      wq_head   = 0;
      wq_tail   = 0;
      wd_head   = 0;
      wd_tail   = 0;
      write_seq = 0;
      for (int index = 0; index < PENDING; index++) begin
        wb_valid[index] = 1'b0;
      end
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        wq_req[wq_tail%REQ_SLOTS] = wr_req;
        wq_tail++;
      end
      if (wr_data_valid && wr_data_ready) begin
        wd_beat[wd_tail%DATA_SLOTS] = wr_data;
        wd_tail++;
      end

      // Form a burst once all its beats are in
      head_request = wq_req[wq_head%REQ_SLOTS];
      if ((wq_head != wq_tail) && ((wd_tail - wd_head) > int'(head_request.len))) begin
        slot = free_write_slot();
        if (slot >= 0) begin
          ppk_wr_req_t request;
          request = head_request;
          wq_head++;
          if (!burst_ok(request.addr, request.len)) begin
            protocol_errors++;
            $display("ctx_memory: bad write burst addr %h len %0d", request.addr, request.len);
          end
          wb_valid[slot] = 1'b1;
          wb_tag[slot]   = int'(request.tag);
          wb_seq[slot]   = write_seq;
          write_seq++;
          wb_time[slot] = due(write_latency_min, write_latency_max);
          wb_addr[slot] = request.addr;
          wb_len[slot]  = int'(request.len);
          for (int beat = 0; beat <= int'(request.len); beat++) begin
            ppk_wr_data_t data;
            data = wd_beat[wd_head%DATA_SLOTS];
            wd_head++;
            wb_data[slot][beat] = data.data;
            if ((data.last != (beat == int'(request.len))) || (data.strb != '1)) begin
              protocol_errors++;
              $display("ctx_memory: bad write beat %0d of burst at %h", beat, request.addr);
            end
          end
        end
      end
      wr_req_ready <= ((wq_tail - wq_head) < REQ_SLOTS) && (($urandom % 100) < ready_percent);
      wr_data_ready <= ((wd_tail - wd_head) < (DATA_SLOTS - BURST_MAX)) &&
                       (($urandom % 100) < ready_percent);

      // Answer a due burst and only then let its data land
      if (!wr_resp_valid || wr_resp_ready) begin
        slot = pick_write();
        wr_resp_valid <= 1'b0;
        if ((slot >= 0) && (($urandom % 100) < ready_percent)) begin
          offset = wb_addr[slot] - BASE;
          flow   = int'(offset >> 10);
          wr_resp_valid <= 1'b1;
          wr_resp.tag   <= CLIENT_TAG_W'(wb_tag[slot]);
          wr_resp.resp  <= AXI_RESP_OKAY;
          if (fail_all_writes) begin
            wr_resp.resp <= AXI_RESP_SLVERR;
            write_errors_sent++;
          end else if ((int'(offset[9:8]) == write_error_burst[flow]) &&
                       (write_error_count[flow] > 0)) begin
            wr_resp.resp <= AXI_RESP_SLVERR;
            write_error_count[flow]--;
            write_errors_sent++;
          end else begin
            for (int beat = 0; beat <= wb_len[slot]; beat++) begin
              mem[word_of(wb_addr[slot])+beat] = wb_data[slot][beat];
            end
          end
          wb_valid[slot] = 1'b0;
        end
      end
    end
  end

endmodule
