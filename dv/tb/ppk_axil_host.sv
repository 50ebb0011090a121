// AXI4-Lite host

module ppk_axil_host (
  input  logic        clk,
  output logic        awvalid,
  input  logic        awready,
  output logic [15:0] awaddr,
  output logic [2:0]  awprot,
  output logic        wvalid,
  input  logic        wready,
  output logic [31:0] wdata,
  output logic [3:0]  wstrb,
  input  logic        bvalid,
  output logic        bready,
  input  logic [1:0]  bresp,
  output logic        arvalid,
  input  logic        arready,
  output logic [15:0] araddr,
  output logic [2:0]  arprot,
  input  logic        rvalid,
  output logic        rready,
  input  logic [31:0] rdata,
  input  logic [1:0]  rresp
);

  int  timeout = 2000;
  int  skew_max = 3;
  int  errors = 0;
  bit  write_busy = 0;
  bit  read_busy = 0;
  int  writes = 0;
  int  reads = 0;
  bit  verbose = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = '0;
    awprot = '0;
    wdata = '0;
    wstrb = '1;
    araddr = '0;
    arprot = '0;
  end

  function automatic void host_error(input string text);
    $error("ppk_axil_host: %s", text);
    errors++;
  endfunction

  // Drop every request at once, for a reset
  task automatic abandon();
    awvalid <= 0;
    wvalid <= 0;
    bready <= 0;
    arvalid <= 0;
    rready <= 0;
    write_busy = 0;
    read_busy = 0;
  endtask

  task automatic write_strobe(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
    int wait_cycles;
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    while (write_busy) @(posedge clk);
    write_busy = 1;

    // Present address and data with a small random skew between them
    aw_delay = $urandom_range(skew_max, 0);
    w_delay = $urandom_range(skew_max, 0);
    if (aw_delay > 0 && w_delay > 0) aw_delay = 0;
    aw_done = 0;
    w_done = 0;
    wait_cycles = 0;
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) begin
        awvalid <= 1;
        awaddr <= addr;
      end
      if (!w_done && w_delay == 0) begin
        wvalid <= 1;
        wdata <= data;
        wstrb <= strb;
      end
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 0;
      end
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++wait_cycles > timeout) begin
        host_error($sformatf("write 0x%04h not accepted in %0d cycles", addr, timeout));
        abandon();
        return;
      end
    end

    // Take the response, sometimes after a delay
    repeat ($urandom_range(skew_max, 0)) @(posedge clk);
    bready <= 1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (++wait_cycles > timeout) begin
        host_error($sformatf("write 0x%04h got no response in %0d cycles", addr, timeout));
        abandon();
        return;
      end
    end while (!bvalid);
    bready <= 0;
    if (bresp != 2'b00) host_error($sformatf("write 0x%04h response %0d", addr, bresp));
    if (verbose) $display("[%0t] host write 0x%04h = 0x%08h", $time, addr, data);
    writes++;
    write_busy = 0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data);
    write_strobe(addr, data, 4'hF);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    int wait_cycles;
    data = 'x;
    while (read_busy) @(posedge clk);
    read_busy = 1;
    arvalid <= 1;
    araddr <= addr;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (++wait_cycles > timeout) begin
        host_error($sformatf("read 0x%04h not accepted in %0d cycles", addr, timeout));
        abandon();
        return;
      end
    end while (!arready);
    arvalid <= 0;
    repeat ($urandom_range(skew_max, 0)) @(posedge clk);
    rready <= 1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (++wait_cycles > timeout) begin
        host_error($sformatf("read 0x%04h got no data in %0d cycles", addr, timeout));
        abandon();
        return;
      end
    end while (!rvalid);
    rready <= 0;
    data = rdata;
    if (rresp != 2'b00) host_error($sformatf("read 0x%04h response %0d", addr, rresp));
    if (verbose) $display("[%0t] host read 0x%04h = 0x%08h", $time, addr, data);
    reads++;
    read_busy = 0;
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string name);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      host_error($sformatf("%s (0x%04h) read 0x%08h, expected 0x%08h under mask 0x%08h",
                           name, addr, data, expected, mask));
  endtask

  // Poll until (data & mask) == value; ok is 0 when the limit passes first
  task automatic poll(input logic [15:0] addr, input logic [31:0] mask,
                      input logic [31:0] value, input int limit, output bit ok,
                      output logic [31:0] data);
    longint unsigned start;
    ok = 0;
    start = cycle;
    while (cycle - start < longint'(limit)) begin
      read(addr, data);
      if ((data & mask) == (value & mask)) begin
        ok = 1;
        return;
      end
      repeat (4) @(posedge clk);
    end
  endtask

endmodule
