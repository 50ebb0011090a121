// Testbench environment

  // Memory map of the testbench
  localparam logic [63:0] CTX_AREA = 64'h0000_0001_0000_0000;
  localparam logic [63:0] JRING_AREA = 64'h0000_0000_2000_0000;
  localparam logic [63:0] CRING_AREA = 64'h0000_0000_3000_0000;
  localparam logic [63:0] IMAGE_AREA = 64'h0000_0000_4000_0000;
  localparam logic [63:0] PAYLOAD_AREA = 64'h0000_0002_0000_0000;
  localparam logic [63:0] RESULT_AREA = 64'h0000_0000_6000_0000;
  localparam longint unsigned JRING_STRIDE = 64'h40000;
  localparam longint unsigned CRING_STRIDE = 64'h20000;
  localparam longint unsigned IMAGE_STRIDE = 64'h100000;
  localparam longint unsigned PAYLOAD_SPAN = 64'h100_0000;
  localparam longint unsigned RESULT_SPAN = 64'h80_0000;

  // Ring state kept by the testbench
  int              ring_size_log2 [RINGS];
  int              ring_weight [RINGS];
  int unsigned     ring_tail [RINGS];
  int unsigned     ring_submitted [RINGS];
  int unsigned     ring_completed [RINGS];
  int unsigned     ring_cpl_next [RINGS];
  bit              ring_cpl_phase [RINGS];
  bit [RINGS-1:0]  ring_active = '0;
  logic [31:0]     tb_generation = 32'h0;
  logic [63:0]     tb_ctx_base = CTX_AREA;

  // Register addresses
  function automatic logic [15:0] jr_reg(input int ring, input logic [5:0] offset);
    return REG_JRING_BASE + 16'(ring) * REG_STRIDE + 16'(offset);
  endfunction

  function automatic logic [15:0] cr_reg(input int ring, input logic [5:0] offset);
    return REG_CRING_BASE + 16'(ring) * REG_STRIDE + 16'(offset);
  endfunction

  function automatic logic [15:0] sl_reg(input int slot, input logic [5:0] offset);
    return REG_SLOT_BASE + 16'(slot) * REG_STRIDE + 16'(offset);
  endfunction

  function automatic logic [15:0] perf_reg(input int index);
    return REG_PERF_BASE + 16'(4 * index);
  endfunction

  function automatic logic [63:0] jring_base(input int ring);
    return JRING_AREA + JRING_STRIDE * ring;
  endfunction

  function automatic logic [63:0] cring_base(input int ring);
    return CRING_AREA + CRING_STRIDE * ring;
  endfunction

  // Register requests are served by two processes, one for writes and one for reads,
  // so that the host task bodies are compiled once rather than at every call site
  bit              write_server_busy = 0;
  int unsigned     write_server_asked = 0;
  int unsigned     write_server_done = 0;
  logic [15:0]     write_server_addr;
  logic [31:0]     write_server_data;
  logic [3:0]      write_server_strb;
  bit              read_server_busy = 0;
  int unsigned     read_server_asked = 0;
  int unsigned     read_server_done = 0;
  bit              read_server_poll;
  logic [15:0]     read_server_addr;
  logic [31:0]     read_server_data;
  logic [31:0]     read_server_mask;
  logic [31:0]     read_server_value;
  int              read_server_limit;
  bit              read_server_ok;

  initial
    forever begin
      wait (write_server_asked != write_server_done);
      u_host.write_strobe(write_server_addr, write_server_data, write_server_strb);
      write_server_done++;
    end

  initial
    forever begin
      wait (read_server_asked != read_server_done);
      if (read_server_poll)
        u_host.poll(read_server_addr, read_server_mask, read_server_value, read_server_limit,
                    read_server_ok, read_server_data);
      else
        u_host.read(read_server_addr, read_server_data);
      read_server_done++;
    end

  task automatic reg_write_strobe(input logic [15:0] addr, input logic [31:0] data,
                                  input logic [3:0] strb);
    while (write_server_busy) wait (!write_server_busy);
    write_server_busy = 1;
    write_server_addr = addr;
    write_server_data = data;
    write_server_strb = strb;
    write_server_asked++;
    wait (write_server_done == write_server_asked);
    write_server_busy = 0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    reg_write_strobe(addr, data, 4'hF);
  endtask

  task automatic reg_access(input bit poll, input logic [15:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input int limit, output bit ok,
                            output logic [31:0] data);
    while (read_server_busy) wait (!read_server_busy);
    read_server_busy = 1;
    read_server_poll = poll;
    read_server_addr = addr;
    read_server_mask = mask;
    read_server_value = value;
    read_server_limit = limit;
    read_server_asked++;
    wait (read_server_done == read_server_asked);
    data = read_server_data;
    ok = read_server_ok;
    read_server_busy = 0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit ok;
    reg_access(0, addr, '0, '0, 0, ok, data);
  endtask

  task automatic reg_check(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask, input string name);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("%s (0x%04h) read 0x%08h, expected 0x%08h under mask 0x%08h", name, addr,
                         data, expected, mask));
  endtask

  task automatic reg_poll(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int limit, input string what,
                          output logic [31:0] data);
    bit ok;
    reg_access(1, addr, mask, value, limit, ok, data);
    if (!ok)
      tb_error($sformatf("%s: 0x%04h reads 0x%08h after %0d cycles, waiting for 0x%08h under 0x%08h",
                         what, addr, data, limit, value, mask));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset
  task automatic tb_power_on();
    tb_in_reset = 1;
    #100;
    rst_n = 1'b0;
    mem_rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    @(posedge clk);
    tb_in_reset = 0;
    tb_ring_forget();
  endtask

  // Assert reset between clock edges and release it just after an edge
  task automatic tb_reset(input int hold_cycles, input bit with_memory);
    tb_in_reset = 1;
    while (write_server_busy || read_server_busy) @(posedge clk);
    #($urandom_range(2 * HALF_PERIOD - 10, 10));
    rst_n = 1'b0;
    if (with_memory) mem_rst_n = 1'b0;
    u_host.abandon();
    repeat (hold_cycles) @(posedge clk);
    rst_n <= 1'b1;
    mem_rst_n <= 1'b1;
    @(posedge clk);
    tb_in_reset = 0;
    tb_ring_forget();
    tb_jobs_abandon();
  endtask

  function automatic void tb_ring_forget();
    for (int r = 0; r < RINGS; r++) begin
      ring_tail[r] = 0;
      ring_submitted[r] = 0;
      ring_completed[r] = 0;
      ring_cpl_next[r] = 0;
      ring_cpl_phase[r] = 1;
    end
    ring_active = '0;
  endfunction

  // Program one job ring and its completion ring
  task automatic tb_ring_setup(input int ring, input int size_log2, input int weight);
    logic [63:0] jbase;
    logic [63:0] cbase;
    jbase = jring_base(ring);
    cbase = cring_base(ring);
    ring_size_log2[ring] = size_log2;
    ring_weight[ring] = weight;
    u_mem.fill(cring_base(ring), 64'd32 << size_log2, 8'h00);
    reg_write(jr_reg(ring, JR_CTRL), 32'(weight & 8'hFF) << 8);
    reg_write(jr_reg(ring, JR_BASE_LO), jbase[31:0]);
    reg_write(jr_reg(ring, JR_BASE_HI), jbase[63:32]);
    reg_write(jr_reg(ring, JR_SIZE), 32'(size_log2));
    reg_write(cr_reg(ring, CR_BASE_LO), cbase[31:0]);
    reg_write(cr_reg(ring, CR_BASE_HI), cbase[63:32]);
    reg_write(cr_reg(ring, CR_SIZE), 32'(size_log2));
    reg_write(cr_reg(ring, CR_CTRL), 32'(ring % IRQ_LINES) | (32'd1 << 8));
    reg_write(jr_reg(ring, JR_CTRL), 32'd1 | (32'(weight & 8'hFF) << 8));
    ring_tail[ring] = 0;
    ring_submitted[ring] = 0;
    ring_completed[ring] = 0;
    ring_cpl_next[ring] = 0;
    ring_cpl_phase[ring] = 1;
    ring_active[ring] = 1;
  endtask

  // Set the context area and rings, then enable with a fresh generation. Most tests call
  // tb_init, so the ring setup is served by one process started at the end of the testbench.
  // The enable stays in the calling test, which must draw the generation itself and at the
  // same time as before, to keep the random draws of every simulator as they were.
  bit              init_busy = 0;
  int unsigned     init_asked = 0;
  int unsigned     init_done = 0;
  int              init_rings;
  int              init_size_log2;

  task automatic tb_init_server();
    forever begin
      wait (init_asked != init_done);
      tb_init_rings(init_rings, init_size_log2);
      init_done++;
    end
  endtask

  task automatic tb_init(input int rings, input int size_log2);
    while (init_busy) wait (!init_busy);
    init_busy = 1;
    init_rings = rings;
    init_size_log2 = size_log2;
    init_asked++;
    wait (init_done == init_asked);
    init_busy = 0;
    tb_enable();
    tb_collector_start();
  endtask

  task automatic tb_init_rings(input int rings, input int size_log2);
    reg_write(REG_CTX_BASE_LO, tb_ctx_base[31:0]);
    reg_write(REG_CTX_BASE_HI, tb_ctx_base[63:32]);
    for (int r = 0; r < rings; r++) tb_ring_setup(r, size_log2, 1);
  endtask

  task automatic tb_enable();
    if (tb_generation == 0) tb_generation = $urandom() | 32'h1;
    else tb_generation = tb_generation + 32'd1;
    reg_write(REG_GENERATION, tb_generation);
    reg_check(REG_STATUS, 32'h2, 32'h2, "STATUS.ENABLED after GENERATION");
  endtask

  // Read a performance counter
  task automatic tb_perf(input int index, output logic [31:0] value);
    reg_read(perf_reg(index), value);
  endtask

  // Wait for STATUS.IDLE, with the memory model quiet as well
  task automatic tb_wait_idle(input int limit, input string what);
    logic [31:0] data;
    reg_poll(REG_STATUS, 32'h1, 32'h1, limit, what, data);
    if (u_mem.rd_pending != 0 || u_mem.wr_pending != 0)
      tb_error($sformatf("%s: STATUS.IDLE with %0d reads and %0d writes outstanding", what,
                         u_mem.rd_pending, u_mem.wr_pending));
  endtask

  // Memory model settings used by most tests
  task automatic tb_memory_stress();
    u_mem.set_latency(4, 60, 2, 40);
    u_mem.set_pressure(70, 75);
    u_mem.reorder = 1;
    u_mem.reorder_responses = 1;
    u_mem.interleave = 1;
    u_mem.commit_on_b = 1;
  endtask

  task automatic tb_memory_fixed(input int latency);
    u_mem.set_latency(latency, latency, latency, latency);
    u_mem.set_pressure(100, 100);
    u_mem.reorder = 0;
    u_mem.reorder_responses = 0;
    u_mem.interleave = 0;
  endtask
