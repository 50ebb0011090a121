// Completion and error interrupts

module ppk_irq
  import ppk_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  ppk_cring_cfg_t [    RINGS-1:0] csr_all_cring_cfg,
    input  logic           [    RINGS-1:0] csr_irq_cring_clear,
    input  logic           [    RINGS-1:0] csr_irq_cring_mask,
    output logic           [    RINGS-1:0] irq_csr_cring_pending,
    input  logic                           csr_irq_err_active,
    input  logic           [          2:0] csr_irq_err_line,
    input  logic                           result_irq_cpl_valid,
    input  logic           [   RING_W-1:0] result_irq_cpl_ring,
    output logic           [IRQ_LINES-1:0] irq
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned TIMER_W = 16;

  logic [    RINGS-1:0]              pending_q;
  logic [    RINGS-1:0][COUNT_W-1:0] waiting_q;
  logic [    RINGS-1:0][TIMER_W-1:0] timer_q;
  logic [    RINGS-1:0]              pending_set;
  logic [IRQ_LINES-1:0]              irq_q;
  logic [IRQ_LINES-1:0]              line_active;

  // Base addresses, sizes and heads belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              unused_cfg;
  assign unused_cfg = ^csr_all_cring_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    logic               record;
    logic [COUNT_W-1:0] limit;
    logic [  COUNT_W:0] waiting_next;
    logic               count_reached;
    logic               time_passed;

    assign record = result_irq_cpl_valid && (result_irq_cpl_ring == RING_W'(ring));
    assign limit = (csr_all_cring_cfg[ring].coalesce_count == '0) ? COUNT_W'(1) :
        csr_all_cring_cfg[ring].coalesce_count;
    assign waiting_next = {1'b0, waiting_q[ring]} + 1'b1;
    assign count_reached = record && (waiting_next >= {1'b0, limit});

    // The timer runs while records wait unsignalled and sets the bit on its own, so the last
    // records of a burst are signalled without a later record
    assign time_passed = (waiting_q[ring] != '0) &&
        (csr_all_cring_cfg[ring].coalesce_cycles != '0) &&
        (timer_q[ring] >= csr_all_cring_cfg[ring].coalesce_cycles);
    assign pending_set[ring] = count_reached || time_passed;

    // Count records and time since the first unsignalled one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[ring] <= '0;
        timer_q[ring]   <= '0;
      end else if (pending_set[ring]) begin
        waiting_q[ring] <= '0;
        timer_q[ring]   <= '0;
      end else if (record) begin
        waiting_q[ring] <= waiting_next[COUNT_W-1:0];
        if ((waiting_q[ring] != '0) && (timer_q[ring] != '1)) begin
          timer_q[ring] <= timer_q[ring] + 1'b1;
        end
      end else if ((waiting_q[ring] != '0) && (timer_q[ring] != '1)) begin
        timer_q[ring] <= timer_q[ring] + 1'b1;
      end
    end
  end

  // Pending bits, a new event wins over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~csr_irq_cring_clear) | pending_set;
    end
  end

  // Combine onto the lines
  always_comb begin
    line_active = '0;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (pending_q[ring] && csr_irq_cring_mask[ring]) begin
        line_active[csr_all_cring_cfg[ring].irq_line] = 1'b1;
      end
    end
    if (csr_irq_err_active) begin
      line_active[csr_irq_err_line] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= '0;
    end else begin
      irq_q <= line_active;
    end
  end

  assign irq = irq_q;
  assign irq_csr_cring_pending = pending_q;

endmodule
