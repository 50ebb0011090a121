// Slot reference count proof harness

module ppk_refcount_formal
  import ppk_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = 2,
    parameter int unsigned COUNT_W = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cmd_valid,
    input ppk_slot_cmd_e                cmd,
    input logic            [SLOT_W-1:0] cmd_slot,
    input logic                         done_valid,
    input logic            [SLOT_W-1:0] done_slot,
    input ppk_load_error_e              done_error,
    input ppk_slot_ref_t                ring_inc,
    input ppk_slot_ref_t                ctx_inc,
    input ppk_slot_ref_t                ctx_dec,
    input ppk_slot_ref_t                result_dec
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  ppk_slot_state_e [SLOT_COUNT-1:0]              slot_state;
  logic            [SLOT_COUNT-1:0][EPOCH_W-1:0] slot_epoch;
  logic            [SLOT_COUNT-1:0][COUNT_W-1:0] slot_count;
  ppk_load_error_e [SLOT_COUNT-1:0]              slot_error;
  logic                                          load_accept;

  logic                                          init_q = 1'b1;
  logic                                          past_valid_q = 1'b0;
  ppk_slot_state_e [SLOT_COUNT-1:0]              past_state_q;
  logic            [SLOT_COUNT-1:0][COUNT_W-1:0] past_count_q;
  logic            [SLOT_COUNT-1:0]              past_inc_q;
  logic            [SLOT_COUNT-1:0]              past_check_q;

  ppk_rsm_slots #(
      .SLOT_COUNT(SLOT_COUNT),
      .COUNT_W   (COUNT_W)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd        (cmd),
      .cmd_slot   (cmd_slot),
      .load_accept(load_accept),
      .done_valid (done_valid),
      .done_slot  (done_slot),
      .done_error (done_error),
      .ring_inc   (ring_inc),
      .ctx_inc    (ctx_inc),
      .ctx_dec    (ctx_dec),
      .result_dec (result_dec),
      .slot_state (slot_state),
      .slot_epoch (slot_epoch),
      .slot_count (slot_count),
      .slot_error (slot_error)
  );

  // Reset once at the start, then run
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    past_valid_q <= !init_q;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // A descriptor check passes only on an active slot, contexts name only slots they may hold,
  // and the loader finishes only loading slots
  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (ring_inc.valid && (ring_inc.slot == SLOT_W'(slot))) begin
        assume (slot_state[slot] == SLOT_ACTIVE);
      end
      if (ctx_inc.valid && (ctx_inc.slot == SLOT_W'(slot))) begin
        assume ((slot_state[slot] == SLOT_ACTIVE) || (slot_state[slot] == SLOT_DRAINING));
      end
      if (done_valid && (done_slot == SLOT_W'(slot))) begin
        assume (slot_state[slot] == SLOT_LOADING);
      end
    end
  end

  // Keep last cycle's view of every slot
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      past_state_q[slot] <= slot_state[slot];
      past_count_q[slot] <= slot_count[slot];
      past_inc_q[slot] <= (u_slots.ring_inc_q.valid && (u_slots.ring_inc_q.slot == SLOT_W'(slot))) ||
                          (ctx_inc.valid && (ctx_inc.slot == SLOT_W'(slot)));
      past_check_q[slot] <= ring_inc.valid && (ring_inc.slot == SLOT_W'(slot));
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (rst_n) begin
        // Free only with a zero count, and loading holds none either
        assert ((slot_state[slot] != SLOT_FREE) || (slot_count[slot] == '0));
        assert ((slot_state[slot] != SLOT_LOADING) || (slot_count[slot] == '0));
      end
      if (rst_n && past_valid_q) begin
        // A slot referenced at a descriptor check is still held in the next cycle, when the
        // reference reaches its count
        assert (!past_check_q[slot] ||
                (slot_state[slot] == SLOT_ACTIVE) || (slot_state[slot] == SLOT_DRAINING));
        // No move from draining to free with an increment in that cycle
        assert (!((past_state_q[slot] == SLOT_DRAINING) && past_inc_q[slot] &&
                  (slot_state[slot] == SLOT_FREE)));
        // The count never wraps
        assert (!((past_count_q[slot] == '0) && (slot_count[slot] == COUNT_MAX)));
        assert (!((past_count_q[slot] == COUNT_MAX) && (slot_count[slot] == '0)));
      end
    end
  end

endmodule
