// Interrupt checker

module ppk_irq_check
  import ppk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [    RINGS-1:0] irq_csr_cring_pending,
    input logic [    RINGS-1:0] csr_irq_cring_mask,
    input logic                 csr_irq_err_active,
    input logic [IRQ_LINES-1:0] irq
);

  assert property (@(posedge clk) !rst_n |-> (irq == '0))
  else $error("interrupt line high in reset");

  // A line follows its sources a cycle later
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      ((irq_csr_cring_pending & csr_irq_cring_mask) == '0) && !csr_irq_err_active
  ) |-> (irq == '0))
  else $error("interrupt line without a source");

endmodule
