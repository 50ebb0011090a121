// Ruleset slot states and reference counts

module ppk_rsm_slots
  import ppk_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = SLOTS,
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Commands
    input  logic                       cmd_valid,
    input  ppk_slot_cmd_e              cmd,
    input  logic          [SLOT_W-1:0] cmd_slot,
    output logic                       load_accept,

    // Load results
    input logic                         done_valid,
    input logic            [SLOT_W-1:0] done_slot,
    input ppk_load_error_e              done_error,

    // Reference changes
    input ppk_slot_ref_t ring_inc,
    input ppk_slot_ref_t ctx_inc,
    input ppk_slot_ref_t ctx_dec,
    input ppk_slot_ref_t result_dec,

    output ppk_slot_state_e [SLOT_COUNT-1:0]              slot_state,
    output logic            [SLOT_COUNT-1:0][EPOCH_W-1:0] slot_epoch,
    output logic            [SLOT_COUNT-1:0][COUNT_W-1:0] slot_count,
    output ppk_load_error_e [SLOT_COUNT-1:0]              slot_error
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  ppk_slot_state_e [SLOT_COUNT-1:0]              state_q;
  logic            [SLOT_COUNT-1:0][EPOCH_W-1:0] epoch_q;
  logic            [SLOT_COUNT-1:0][COUNT_W-1:0] count_q;
  ppk_load_error_e [SLOT_COUNT-1:0]              error_q;

  logic                                          cmd_free;
  ppk_slot_ref_t                                 ring_inc_q;

  // Look up the commanded slot
  always_comb begin
    cmd_free = 1'b0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if ((cmd_slot == SLOT_W'(slot)) && (state_q[slot] == SLOT_FREE)) begin
        cmd_free = 1'b1;
      end
    end
  end

  assign load_accept = cmd_valid && (cmd == SLOT_CMD_LOAD) && cmd_free;

  // Apply a descriptor's reference one cycle after its check, to keep the check's offset adder
  // and the count adder on separate paths. The check passed on an ACTIVE slot, which can only
  // have moved to DRAINING since, and the increment then holds off its drain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_inc_q <= '0;
    end else begin
      ring_inc_q <= ring_inc;
    end
  end

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    logic [        1:0] inc_count;
    logic [        1:0] dec_count;
    logic               count_enable;
    logic [COUNT_W-1:0] count_next;
    logic               drained;
    logic               cmd_hit;
    logic               done_hit;
    logic [COUNT_W-1:0] count_up_one;
    logic [COUNT_W-1:0] count_up_two;
    logic [COUNT_W-1:0] count_down_one;
    logic [COUNT_W-1:0] count_down_two;

    assign cmd_hit = cmd_valid && (cmd_slot == SLOT_W'(slot));
    assign done_hit = done_valid && (done_slot == SLOT_W'(slot));

    // Count this cycle's references
    assign inc_count = 2'(ring_inc_q.valid && (ring_inc_q.slot == SLOT_W'(slot))) +
                       2'(ctx_inc.valid && (ctx_inc.slot == SLOT_W'(slot)));
    assign dec_count = 2'(ctx_dec.valid && (ctx_dec.slot == SLOT_W'(slot))) +
                       2'(result_dec.valid && (result_dec.slot == SLOT_W'(slot)));

    // Form every possible next count from the register alone, so that the reference strobes,
    // which arrive late from other units, only select one. Saturate at both ends rather than
    // wrap; the checker flags either case.
    assign count_up_one = (count_q[slot] == COUNT_MAX) ? COUNT_MAX : count_q[slot] + COUNT_W'(1);
    assign count_up_two   = (count_q[slot] >= COUNT_MAX - COUNT_W'(1)) ? COUNT_MAX :
                            count_q[slot] + COUNT_W'(2);
    assign count_down_one = (count_q[slot] == '0) ? '0 : count_q[slot] - COUNT_W'(1);
    assign count_down_two = (count_q[slot] <= COUNT_W'(1)) ? '0 : count_q[slot] - COUNT_W'(2);
    assign count_enable = (inc_count != dec_count);

    always_comb begin
      unique case ({
        inc_count, dec_count
      })
        {2'd1, 2'd0}, {2'd2, 2'd1} : count_next = count_up_one;
        {2'd2, 2'd0} :               count_next = count_up_two;
        {2'd0, 2'd1}, {2'd1, 2'd2} : count_next = count_down_one;
        {2'd0, 2'd2} :               count_next = count_down_two;
        default:                     count_next = count_q[slot];
      endcase
    end

    // Zero after this cycle's decrements, with no increment arriving; avoids the adder
    assign drained = (inc_count == '0) && (count_q[slot] <= COUNT_W'(dec_count));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[slot] <= '0;
      end else if (count_enable) begin
        count_q[slot] <= count_next;
      end
    end

    // Move the slot state
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[slot] <= SLOT_FREE;
        epoch_q[slot] <= '0;
        error_q[slot] <= LOAD_OK;
      end else begin
        unique case (state_q[slot])
          SLOT_FREE: begin
            if (cmd_hit && (cmd == SLOT_CMD_LOAD)) begin
              state_q[slot] <= SLOT_LOADING;
              error_q[slot] <= LOAD_OK;
            end else if (cmd_hit && (cmd == SLOT_CMD_RETIRE)) begin
              error_q[slot] <= LOAD_BUSY;
            end
          end
          SLOT_LOADING: begin
            if (done_hit) begin
              state_q[slot] <= (done_error == LOAD_OK) ? SLOT_ACTIVE : SLOT_FREE;
              error_q[slot] <= done_error;
              if (done_error == LOAD_OK) begin
                epoch_q[slot] <= epoch_q[slot] + 1'b1;
              end
            end
            // A command on a loading slot is the later one, so its BUSY wins
            if (cmd_hit && (cmd != SLOT_CMD_NONE)) begin
              error_q[slot] <= LOAD_BUSY;
            end
          end
          SLOT_ACTIVE: begin
            if (cmd_hit && (cmd == SLOT_CMD_RETIRE)) begin
              state_q[slot] <= SLOT_DRAINING;
              error_q[slot] <= LOAD_OK;
            end else if (cmd_hit && (cmd == SLOT_CMD_LOAD)) begin
              error_q[slot] <= LOAD_BUSY;
            end
          end
          SLOT_DRAINING: begin
            if (drained) begin
              state_q[slot] <= SLOT_FREE;
            end
            if (cmd_hit && (cmd != SLOT_CMD_NONE)) begin
              error_q[slot] <= LOAD_BUSY;
            end
          end
          default: begin
            state_q[slot] <= SLOT_FREE;
          end
        endcase
      end
    end
  end

  assign slot_state = state_q;
  assign slot_epoch = epoch_q;
  assign slot_count = count_q;
  assign slot_error = error_q;

endmodule
