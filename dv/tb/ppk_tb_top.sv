// Pupuke-DPI top-level testbench

`timescale 1ps/1ps

module ppk_tb_top;
  import ppk_pkg::*;
  import ppk_rule_pkg::*;
  import ppk_ref_pkg::*;

  localparam time HALF_PERIOD = 1390;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;

  // Register port
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0]  s_axil_awprot;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0]  s_axil_wstrb;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [1:0]  s_axil_bresp;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0]  s_axil_arprot;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0]  s_axil_rresp;

  // Memory port
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [5:0]   m_axi_awid;
  logic [63:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [31:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [5:0]   m_axi_bid;
  logic [1:0]   m_axi_bresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [5:0]   m_axi_arid;
  logic [63:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [5:0]   m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0]   m_axi_rresp;
  logic         m_axi_rlast;

  logic [7:0]   irq;

  ppk_top u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_bresp    (m_axi_bresp),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rdata    (m_axi_rdata),
    .m_axi_rresp    (m_axi_rresp),
    .m_axi_rlast    (m_axi_rlast),
    .irq            (irq)
  );

  ppk_axi_mem u_mem (
    .clk     (clk),
    .rst_n   (mem_rst_n),
    .awvalid (m_axi_awvalid),
    .awready (m_axi_awready),
    .awid    (m_axi_awid),
    .awaddr  (m_axi_awaddr),
    .awlen   (m_axi_awlen),
    .awsize  (m_axi_awsize),
    .awburst (m_axi_awburst),
    .awcache (m_axi_awcache),
    .awprot  (m_axi_awprot),
    .wvalid  (m_axi_wvalid),
    .wready  (m_axi_wready),
    .wdata   (m_axi_wdata),
    .wstrb   (m_axi_wstrb),
    .wlast   (m_axi_wlast),
    .bvalid  (m_axi_bvalid),
    .bready  (m_axi_bready),
    .bid     (m_axi_bid),
    .bresp   (m_axi_bresp),
    .arvalid (m_axi_arvalid),
    .arready (m_axi_arready),
    .arid    (m_axi_arid),
    .araddr  (m_axi_araddr),
    .arlen   (m_axi_arlen),
    .arsize  (m_axi_arsize),
    .arburst (m_axi_arburst),
    .arcache (m_axi_arcache),
    .arprot  (m_axi_arprot),
    .rvalid  (m_axi_rvalid),
    .rready  (m_axi_rready),
    .rid     (m_axi_rid),
    .rdata   (m_axi_rdata),
    .rresp   (m_axi_rresp),
    .rlast   (m_axi_rlast)
  );

  ppk_axil_host u_host (
    .clk     (clk),
    .awvalid (s_axil_awvalid),
    .awready (s_axil_awready),
    .awaddr  (s_axil_awaddr),
    .awprot  (s_axil_awprot),
    .wvalid  (s_axil_wvalid),
    .wready  (s_axil_wready),
    .wdata   (s_axil_wdata),
    .wstrb   (s_axil_wstrb),
    .bvalid  (s_axil_bvalid),
    .bready  (s_axil_bready),
    .bresp   (s_axil_bresp),
    .arvalid (s_axil_arvalid),
    .arready (s_axil_arready),
    .araddr  (s_axil_araddr),
    .arprot  (s_axil_arprot),
    .rvalid  (s_axil_rvalid),
    .rready  (s_axil_rready),
    .rdata   (s_axil_rdata),
    .rresp   (s_axil_rresp)
  );

  always #HALF_PERIOD clk = ~clk;

  // Test state
  string           tb_test = "";
  int              tb_seed = 1;
  int              tb_errors = 0;
  longint unsigned tb_cycle = 0;
  longint unsigned tb_cycle_limit = 200000;
  bit              tb_in_reset = 0;
  bit              tb_verbose = 0;

  // Loop bounds are held in variables so that loops of task calls are not unrolled,
  // which would make the compiled model many times larger
  int              n_rings = RINGS;
  int              n_slots = SLOTS;
  int              n_segments = SEGMENTS;
  int              n_perf = PERF_COUNTERS;

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  function automatic void tb_error(input string text);
    $error("[%0d] %s", tb_cycle, text);
    tb_errors++;
  endfunction

  function automatic void tb_note(input string text);
    $display("[%0d] %s: %s", tb_cycle, tb_test, text);
  endfunction

  // Fail the test when its cycle limit passes
  always @(posedge clk)
    if (tb_cycle == tb_cycle_limit) begin
      tb_error($sformatf("watchdog: test %s still running after %0d cycles", tb_test,
                         tb_cycle_limit));
      tb_finish();
    end

  // A random start state can begin with the engine's internal reset already asserted. The
  // fall of rst_n at power-on is then no edge for its flops, which keep their start value
  // until the first clock edge, so every check of reset starts after that edge.
`ifndef __ICARUS__
  initial begin
    $assertoff(0, u_dut);
    @(posedge clk);
    #1 $asserton(0, u_dut);
  end
`endif

  // Check that no port transfers while the engine is in reset
  always @(posedge clk)
    if (tb_in_reset && !rst_n && tb_cycle > 0) begin
      if ({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
           m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready} !== '0)
        tb_error("a ready or valid output is not low during reset");
      if (irq !== '0) tb_error($sformatf("irq is 0x%02h during reset", irq));
    end

  `include "ppk_tb_env.svh"
  `include "ppk_tb_jobs.svh"
  `include "ppk_tb_model.svh"
  `include "ppk_tb_image.svh"
  `include "ppk_tb_probe.svh"
  `include "ppk_test_regs.svh"
  `include "ppk_test_reset.svh"
  `include "ppk_test_match.svh"
  `include "ppk_test_review.svh"
  `include "ppk_test_traffic.svh"
  `include "ppk_test_perf.svh"
  `include "ppk_test_floor.svh"
  `include "ppk_test_flow.svh"
  `include "ppk_test_hang.svh"
  `include "ppk_test_release.svh"
  `include "ppk_test_rows.svh"
  `include "ppk_test_cover.svh"
  `include "ppk_test_record.svh"
  `include "ppk_test_fetch.svh"
  `include "ppk_test_verifier.svh"
  `include "ppk_test_edge.svh"
  `include "ppk_test_track.svh"
  `include "ppk_test_clip.svh"
  `include "ppk_test_arbiter.svh"
  `include "ppk_test_wide.svh"
  `include "ppk_test_runs.svh"
  `include "ppk_test_restore.svh"
  `include "ppk_test_count.svh"
  `include "ppk_test_latency.svh"
  `include "ppk_test_first.svh"
  `include "ppk_test_split.svh"

  task automatic tb_finish();
    int total;
    tb_final_checks();
    total = tb_errors + u_mem.errors + u_host.errors;
    $display("%s: %0d testbench, %0d memory, %0d host errors in %0d cycles", tb_test, tb_errors,
             u_mem.errors, u_host.errors, tb_cycle);
    if (total == 0) $display("TEST PASSED: %s", tb_test);
    else $display("TEST FAILED: %s", tb_test);
    $finish;
  endtask

  // Each test starts from its own process, which keeps every compiled process small
  bit tb_started = 0;
  bit tb_claimed = 0;
  bit tb_ended = 0;

  `define PPK_TEST(name) \
    initial begin \
      wait (tb_started); \
      if (tb_test == `"name`") begin \
        tb_claimed = 1; \
        test_``name(); \
        tb_ended = 1; \
      end \
    end

  `PPK_TEST(reg_reset)
  `PPK_TEST(reg_access)
  `PPK_TEST(reset_first_cycle)
  `PPK_TEST(reset_alone)
  `PPK_TEST(malformed)
  `PPK_TEST(reset_traffic)
  `PPK_TEST(stop_idle)
  `PPK_TEST(literal)
  `PPK_TEST(multi_component)
  `PPK_TEST(nocase)
  `PPK_TEST(approx_abcd)
  `PPK_TEST(approx_offset)
  `PPK_TEST(counter_window)
  `PPK_TEST(split_align)
  `PPK_TEST(lanes_busy)
  `PPK_TEST(wrr_rings)
  `PPK_TEST(dma_error)
  `PPK_TEST(load_while_scan)
  `PPK_TEST(retire_saved)
  `PPK_TEST(gap_overlap)
  `PPK_TEST(match_limit)
  `PPK_TEST(cycle_budget)
  `PPK_TEST(dr01)
  `PPK_TEST(dr02)
  `PPK_TEST(dr03)
  `PPK_TEST(dr04)
  `PPK_TEST(dr06)
  `PPK_TEST(dr07)
  `PPK_TEST(dr09)
  `PPK_TEST(dr10)
  `PPK_TEST(dr13)
  `PPK_TEST(perf_scan)
  `PPK_TEST(perf_scan_text)
  `PPK_TEST(perf_floor)
  `PPK_TEST(perf_switch)
  `PPK_TEST(perf_latency)
  `PPK_TEST(hang)
  `PPK_TEST(ctx_no_victim)
  `PPK_TEST(approx_refill)
  `PPK_TEST(restart_prefix)
  `PPK_TEST(loss_carry)
  `PPK_TEST(two_flow_tracker)
  `PPK_TEST(split_class)
  `PPK_TEST(hitless_replace)
  `PPK_TEST(release_pair)
  `PPK_TEST(malformed_stream)
  `PPK_TEST(dr23)
  `PPK_TEST(dr24)
  `PPK_TEST(dr27)
  `PPK_TEST(overflow_loss)
  `PPK_TEST(result_error)
  `PPK_TEST(cpl_ring_full)
  `PPK_TEST(result_error_formed)
  `PPK_TEST(release_order)
  `PPK_TEST(desc_error)
  `PPK_TEST(dr52)
  `PPK_TEST(php_ruleset)
  `PPK_TEST(slot_change)
  `PPK_TEST(approx_one_byte)
  `PPK_TEST(perf_floor_load)
  `PPK_TEST(job_smoke)
  `PPK_TEST(approx_full)
  `PPK_TEST(offset_top)
  `PPK_TEST(class_restore)
  `PPK_TEST(interval_clip)
  `PPK_TEST(restore_reserve)
  `PPK_TEST(wrr_fetch_order)
  `PPK_TEST(wrr_dispatch_share)
  `PPK_TEST(clip_gap_sweep)
  `PPK_TEST(clip_middle)
  `PPK_TEST(clip_counter)
  `PPK_TEST(clip_save)
  `PPK_TEST(wide_merge)
  `PPK_TEST(anchor_limits)
  `PPK_TEST(wide_save)
  `PPK_TEST(image_version)
  `PPK_TEST(run_wrap)
  `PPK_TEST(run_adjacent)
  `PPK_TEST(run_cap_after)
  `PPK_TEST(run_trim)
  `PPK_TEST(held_empty_table)
  `PPK_TEST(held_empty_save)
  `PPK_TEST(restore_random)
  `PPK_TEST(count_cap_reach)
  `PPK_TEST(count_counter)
  `PPK_TEST(count_forward)
  `PPK_TEST(count_random)
  `PPK_TEST(count_random_wide)
  `PPK_TEST(save_unusable)
  `PPK_TEST(clip_restore)
  `PPK_TEST(restore_gate)
  `PPK_TEST(perf_latency_save)
  `PPK_TEST(restore_wait)
  `PPK_TEST(perf_latency_first)
  `PPK_TEST(bucket_split)
  `PPK_TEST(perf_scan_mixed)

  initial begin
    int seed_state;
    if (!$value$plusargs("TEST=%s", tb_test)) tb_test = "reg_reset";
    if (!$value$plusargs("SEED=%d", tb_seed)) tb_seed = 1;
    if ($test$plusargs("VERBOSE")) tb_verbose = 1;
    // Seed through a copy, because Icarus writes the generator state back to the argument
    seed_state = tb_seed;
    void'($urandom(seed_state));
    $display("%s: seed %0d", tb_test, tb_seed);

    tb_power_on();
    tb_started = 1;
    #1;
    if (!tb_claimed) tb_error($sformatf("no test named %s in this build", tb_test));
    else wait (tb_ended);
    tb_finish();
  end

  // Serving processes, declared after every other process. Some simulators seed each static
  // process in the order of declaration, and the tests must keep the random draws they had.
  initial tb_init_server();
  initial tb_load_server();
  initial tb_collector();

endmodule
