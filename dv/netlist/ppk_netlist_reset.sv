// Netlist reset check

`timescale 1ps/1ps

module ppk_netlist_reset;

  localparam time HALF_PERIOD = 1390;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 32;

  logic clk = 1'b0;
  logic rst_n;

  // Register port
  logic         s_axil_awready;
  logic         s_axil_wready;
  logic         s_axil_bvalid;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_arready;
  logic         s_axil_rvalid;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;

  // Memory port
  logic         m_axi_awvalid;
  logic [5:0]   m_axi_awid;
  logic [63:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_wvalid;
  logic [255:0] m_axi_wdata;
  logic [31:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bready;
  logic         m_axi_arvalid;
  logic [5:0]   m_axi_arid;
  logic [63:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_rready;

  logic [7:0]   irq;

  int errors = 0;
  int control_errors = 0;

  always #HALF_PERIOD clk = ~clk;

  // Hold every input idle, with every response channel ready and empty
  ppk_top u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (1'b0),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (16'h0),
    .s_axil_awprot  (3'h0),
    .s_axil_wvalid  (1'b0),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (32'h0),
    .s_axil_wstrb   (4'h0),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (1'b1),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (1'b0),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (16'h0),
    .s_axil_arprot  (3'h0),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (1'b1),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (1'b1),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (1'b1),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (1'b0),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (6'h0),
    .m_axi_bresp    (2'h0),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (1'b1),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (1'b0),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (6'h0),
    .m_axi_rdata    (256'h0),
    .m_axi_rresp    (2'h0),
    .m_axi_rlast    (1'b0),
    .irq            (irq)
  );

  // Report one output that holds X or Z. A payload output counts only while its channel's
  // valid is high, since AXI leaves it free otherwise; an unknown valid counts as high.
  task automatic check_output(input string name, input logic [255:0] value, input int width,
                              input bit control, input int cycle, input logic valid = 1'b1);
    logic [255:0] mask;
    mask = (width == 256) ? '1 : ((256'h1 << width) - 256'h1);
    if ((control || (valid !== 1'b0)) && $isunknown(value & mask)) begin
      errors++;
      if (control) control_errors++;
      if (errors <= 40)
        $display("ERROR: cycle %0d after reset: %s output %s is %h", cycle, control ? "control" : "payload",
                 name, value & mask);
    end
  endtask

  task automatic check_outputs(input int cycle);
    check_output("s_axil_awready", 256'(s_axil_awready), 1, 1, cycle);
    check_output("s_axil_wready", 256'(s_axil_wready), 1, 1, cycle);
    check_output("s_axil_bvalid", 256'(s_axil_bvalid), 1, 1, cycle);
    check_output("s_axil_bresp", 256'(s_axil_bresp), 2, 1, cycle);
    check_output("s_axil_arready", 256'(s_axil_arready), 1, 1, cycle);
    check_output("s_axil_rvalid", 256'(s_axil_rvalid), 1, 1, cycle);
    check_output("s_axil_rdata", 256'(s_axil_rdata), 32, 0, cycle, s_axil_rvalid);
    check_output("s_axil_rresp", 256'(s_axil_rresp), 2, 1, cycle);
    check_output("m_axi_awvalid", 256'(m_axi_awvalid), 1, 1, cycle);
    check_output("m_axi_awid", 256'(m_axi_awid), 6, 0, cycle, m_axi_awvalid);
    check_output("m_axi_awaddr", 256'(m_axi_awaddr), 64, 0, cycle, m_axi_awvalid);
    check_output("m_axi_awlen", 256'(m_axi_awlen), 8, 0, cycle, m_axi_awvalid);
    check_output("m_axi_awsize", 256'(m_axi_awsize), 3, 0, cycle, m_axi_awvalid);
    check_output("m_axi_awburst", 256'(m_axi_awburst), 2, 0, cycle, m_axi_awvalid);
    check_output("m_axi_awcache", 256'(m_axi_awcache), 4, 0, cycle, m_axi_awvalid);
    check_output("m_axi_awprot", 256'(m_axi_awprot), 3, 0, cycle, m_axi_awvalid);
    check_output("m_axi_wvalid", 256'(m_axi_wvalid), 1, 1, cycle);
    check_output("m_axi_wdata", m_axi_wdata, 256, 0, cycle, m_axi_wvalid);
    check_output("m_axi_wstrb", 256'(m_axi_wstrb), 32, 0, cycle, m_axi_wvalid);
    check_output("m_axi_wlast", 256'(m_axi_wlast), 1, 0, cycle, m_axi_wvalid);
    check_output("m_axi_bready", 256'(m_axi_bready), 1, 1, cycle);
    check_output("m_axi_arvalid", 256'(m_axi_arvalid), 1, 1, cycle);
    check_output("m_axi_arid", 256'(m_axi_arid), 6, 0, cycle, m_axi_arvalid);
    check_output("m_axi_araddr", 256'(m_axi_araddr), 64, 0, cycle, m_axi_arvalid);
    check_output("m_axi_arlen", 256'(m_axi_arlen), 8, 0, cycle, m_axi_arvalid);
    check_output("m_axi_arsize", 256'(m_axi_arsize), 3, 0, cycle, m_axi_arvalid);
    check_output("m_axi_arburst", 256'(m_axi_arburst), 2, 0, cycle, m_axi_arvalid);
    check_output("m_axi_arcache", 256'(m_axi_arcache), 4, 0, cycle, m_axi_arvalid);
    check_output("m_axi_arprot", 256'(m_axi_arprot), 3, 0, cycle, m_axi_arvalid);
    check_output("m_axi_rready", 256'(m_axi_rready), 1, 1, cycle);
    check_output("irq", 256'(irq), 8, 1, cycle);
  endtask

  initial begin
    // Assert reset at the start, with every register still unknown
    $display("netlist reset: reset held for %0d cycles", RESET_CYCLES);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Sample every output between edges, from the release on
    $display("netlist reset: checking every output for %0d cycles", CHECK_CYCLES);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      check_outputs(cycle);
      @(negedge clk);
    end

    $display("netlist reset: %0d unknown output samples, %0d of them on control outputs", errors,
             control_errors);
    if (errors == 0) $display("TEST PASSED: netlist_reset");
    else $display("TEST FAILED: netlist_reset");
    $finish;
  end

endmodule
