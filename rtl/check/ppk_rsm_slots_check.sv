// Slot state and reference count checker

module ppk_rsm_slots_check
  import ppk_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = SLOTS,
    parameter int unsigned COUNT_W = 32
) (
    // A checker watches only the fields it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                          clk,
    input logic                                          rst_n,
    input ppk_slot_state_e [SLOT_COUNT-1:0]              slot_state,
    input logic            [SLOT_COUNT-1:0][COUNT_W-1:0] slot_count,
    input ppk_slot_ref_t                                 ring_check,
    input ppk_slot_ref_t                                 ring_inc,
    input ppk_slot_ref_t                                 ctx_inc,
    input ppk_slot_ref_t                                 ctx_dec,
    input ppk_slot_ref_t                                 result_dec
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    logic [      1:0] inc_count;
    logic [      1:0] dec_count;
    logic [COUNT_W:0] count_sum;

    assign inc_count = 2'(ring_inc.valid && (ring_inc.slot == SLOT_W'(slot))) +
                       2'(ctx_inc.valid && (ctx_inc.slot == SLOT_W'(slot)));
    assign dec_count = 2'(ctx_dec.valid && (ctx_dec.slot == SLOT_W'(slot))) +
                       2'(result_dec.valid && (result_dec.slot == SLOT_W'(slot)));
    assign count_sum = (COUNT_W + 1)'(slot_count[slot]) + (COUNT_W + 1)'(inc_count);

    // Free and loading slots hold no reference
    assert property (@(posedge clk) disable iff (!rst_n)
      (slot_state[slot] == SLOT_FREE) |-> (slot_count[slot] == '0))
    else $error("slot %0d free with a nonzero count", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
      (slot_state[slot] == SLOT_LOADING) |-> (slot_count[slot] == '0))
    else $error("slot %0d loading with a nonzero count", slot);

    // An increment keeps a draining slot alive
    assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_state[slot] == SLOT_DRAINING) && (inc_count != '0)) |=>
      (slot_state[slot] != SLOT_FREE))
    else $error("slot %0d freed in the cycle of an increment", slot);

    // A descriptor check takes a reference only on an active slot
    assert property (@(posedge clk) disable iff (!rst_n)
      (ring_check.valid && (ring_check.slot == SLOT_W'(slot))) |->
      (slot_state[slot] == SLOT_ACTIVE))
    else $error("slot %0d referenced by a descriptor while not active", slot);

    // Increments only reach slots that jobs can name
    assert property (@(posedge clk) disable iff (!rst_n)
      (inc_count != '0) |->
      ((slot_state[slot] == SLOT_ACTIVE) || (slot_state[slot] == SLOT_DRAINING)))
    else $error("slot %0d increment while not active or draining", slot);

    // The count never wraps, and no one releases a reference it does not hold
    assert property (@(posedge clk) disable iff (!rst_n) count_sum >= (COUNT_W + 1)'(dec_count))
    else $error("slot %0d count released below zero", slot);

    assert property (@(posedge clk) disable iff (!rst_n)
      (count_sum - (COUNT_W + 1)'(dec_count)) <= (COUNT_W + 1)'(COUNT_MAX))
    else $error("slot %0d count past its width", slot);

    assert property (@(posedge clk) disable iff (!rst_n) !(($past(
        slot_count[slot]
    ) == '0) && (slot_count[slot] == COUNT_MAX)) && !(($past(
        slot_count[slot]
    ) == COUNT_MAX) && (slot_count[slot] == '0)))
    else $error("slot %0d count wrapped", slot);
  end

endmodule
