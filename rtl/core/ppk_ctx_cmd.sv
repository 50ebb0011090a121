// Context commands

module ppk_ctx_cmd
  import ppk_pkg::*;
#(
    parameter  int unsigned ENTRIES = CTX_CACHE_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input  logic         clk,
    input  logic         rst_n,
    input  ppk_ctx_cmd_t csr_ctx_cmd,
    output logic         ctx_csr_cmd_busy,

    // Entry state
    input logic [ENTRIES-1:0] entry_pinned,
    input logic [ENTRIES-1:0] entry_dirty,
    input logic [ENTRIES-1:0] entry_filling,
    input logic [ENTRIES-1:0] entry_saving,
    input logic [ENTRIES-1:0] entry_wb_busy,
    input logic [ENTRIES-1:0] entry_dirty_set,

    // Lookup stage
    input  logic               lookup_busy,
    input  logic               lookup_done,
    input  logic               lookup_mark,
    input  logic               lookup_alloc,
    input  logic [ENTRY_W-1:0] lookup_hit_entry,
    input  logic [ENTRY_W-1:0] lookup_alloc_entry,
    output logic               cmd_lookup_valid,
    output logic [ FLOW_W-1:0] cmd_flow,
    output logic               cmd_hold_flow,
    output logic               cmd_hold_all,

    // Fill and write-back
    input  logic               fill_done_valid,
    input  logic [ENTRY_W-1:0] fill_done_entry,
    input  logic               fill_done_error,
    input  logic               wb_start_fire,
    input  logic [ENTRY_W-1:0] wb_start_entry,
    input  logic               wb_done_valid,
    input  logic [ENTRY_W-1:0] wb_done_entry,
    output logic               cmd_wb_valid,
    output logic               flush_wb_valid,
    output logic [ENTRY_W-1:0] cmd_wb_entry,
    output logic               cmd_unpin,
    output logic               cmd_free,
    output logic [ENTRY_W-1:0] cmd_entry,
    output logic               cmd_idle
);

  typedef logic [ENTRY_W-1:0] entry_index_t;

  typedef enum logic [2:0] {
    CMD_IDLE = 3'd0,
    CMD_FLUSH = 3'd1,
    CMD_INV_START = 3'd2,
    CMD_INV_LOOKUP = 3'd3,
    CMD_INV_WAIT = 3'd4,
    CMD_INV_FILL = 3'd5,
    CMD_INV_WB = 3'd6
  } ppk_ctx_cmd_state_e;

  ppk_ctx_cmd_state_e               cmd_state_q;
  logic               [ FLOW_W-1:0] cmd_flow_q;
  entry_index_t                     cmd_entry_q;
  logic                             cmd_wb_started_q;
  logic                             cmd_accept;
  logic                             cmd_inv_active;
  logic                             flush_accept;
  logic               [ENTRIES-1:0] flush_todo_q;
  logic               [ENTRIES-1:0] flush_wait_q;
  logic               [ENTRIES-1:0] flush_ok;
  logic               [ENTRIES-1:0] flush_ready_q;
  logic               [ENTRIES-1:0] wb_start_mask;
  logic               [ENTRIES-1:0] wb_done_mask;
  logic                             flush_pick_valid;
  entry_index_t                     flush_pick_entry;

  // Hold loads of the command's flow
  assign cmd_inv_active = (cmd_state_q == CMD_INV_START) || (cmd_state_q == CMD_INV_LOOKUP) ||
                          (cmd_state_q == CMD_INV_WAIT) || (cmd_state_q == CMD_INV_FILL) ||
                          (cmd_state_q == CMD_INV_WB);
  assign cmd_hold_all = (cmd_state_q == CMD_INV_START);
  assign cmd_hold_flow = cmd_inv_active;
  assign cmd_flow = cmd_flow_q;
  assign cmd_entry = cmd_entry_q;
  assign cmd_lookup_valid = !lookup_busy && (cmd_state_q == CMD_INV_START);

  // Step the command
  assign cmd_accept = csr_ctx_cmd.valid && (cmd_state_q == CMD_IDLE) &&
                      (csr_ctx_cmd.cmd != CTX_CMD_NONE);
  assign flush_accept = cmd_accept && (csr_ctx_cmd.cmd == CTX_CMD_FLUSH);
  assign cmd_unpin = (cmd_state_q == CMD_INV_FILL) && fill_done_valid &&
                     (fill_done_entry == cmd_entry_q) && !fill_done_error;
  assign cmd_free = (cmd_state_q == CMD_INV_FILL) && fill_done_valid &&
                    (fill_done_entry == cmd_entry_q) && fill_done_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q <= CMD_IDLE;
      cmd_flow_q <= '0;
      cmd_entry_q <= '0;
      cmd_wb_started_q <= 1'b0;
    end else begin
      case (cmd_state_q)
        CMD_IDLE: begin
          if (cmd_accept) begin
            cmd_flow_q <= csr_ctx_cmd.flow_id;
            if (csr_ctx_cmd.cmd == CTX_CMD_FLUSH) begin
              cmd_state_q <= CMD_FLUSH;
            end else begin
              cmd_state_q <= CMD_INV_START;
            end
          end
        end
        CMD_FLUSH: begin
          if ((flush_todo_q == '0) && (flush_wait_q == '0)) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        CMD_INV_START: begin
          if (cmd_lookup_valid) begin
            cmd_state_q <= CMD_INV_LOOKUP;
          end
        end
        CMD_INV_LOOKUP: begin
          if (lookup_done) begin
            cmd_wb_started_q <= 1'b0;
            if (lookup_mark) begin
              cmd_entry_q <= lookup_hit_entry;
              cmd_state_q <= CMD_INV_WB;
            end else if (lookup_alloc) begin
              cmd_entry_q <= lookup_alloc_entry;
              cmd_state_q <= CMD_INV_FILL;
            end else begin
              cmd_entry_q <= lookup_hit_entry;
              cmd_state_q <= CMD_INV_WAIT;
            end
          end
        end
        CMD_INV_WAIT: begin
          if (!entry_pinned[cmd_entry_q] && !entry_saving[cmd_entry_q] &&
              !entry_filling[cmd_entry_q]) begin
            cmd_state_q <= CMD_INV_START;
          end
        end
        CMD_INV_FILL: begin
          if (cmd_unpin) begin
            cmd_state_q <= CMD_INV_START;
          end else if (cmd_free) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        CMD_INV_WB: begin
          if (wb_start_fire && (wb_start_entry == cmd_entry_q)) begin
            cmd_wb_started_q <= 1'b1;
          end
          if (cmd_wb_started_q && wb_done_valid && (wb_done_entry == cmd_entry_q)) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        default: begin
          cmd_state_q <= CMD_IDLE;
        end
      endcase
    end
  end

  assign ctx_csr_cmd_busy = (cmd_state_q != CMD_IDLE);
  assign cmd_idle = (cmd_state_q == CMD_IDLE);

  // Mark this cycle's write-back events per entry
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      wb_start_mask[entry] = wb_start_fire && (wb_start_entry == entry_index_t'(entry));
      wb_done_mask[entry] = wb_done_valid && (wb_done_entry == entry_index_t'(entry));
      flush_ok[entry] = flush_todo_q[entry] && entry_dirty[entry] && !entry_wb_busy[entry] &&
                        !entry_saving[entry] && !entry_filling[entry];
    end
  end

  // Track the entries a FLUSH still has to write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_todo_q  <= '0;
      flush_wait_q  <= '0;
      flush_ready_q <= '0;
    end else begin
      flush_ready_q <= flush_ok;
      if (flush_accept) begin
        flush_todo_q <= (entry_dirty & ~wb_start_mask) | entry_dirty_set;
        flush_wait_q <= (entry_wb_busy & ~wb_done_mask) | wb_start_mask;
      end else begin
        flush_todo_q <= flush_todo_q & ~wb_start_mask;
        flush_wait_q <= (flush_wait_q & ~wb_done_mask) | (flush_todo_q & wb_start_mask);
      end
    end
  end

  always_comb begin
    flush_pick_valid = 1'b0;
    flush_pick_entry = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (flush_ready_q[entry]) begin
        flush_pick_valid = 1'b1;
        flush_pick_entry = entry_index_t'(entry);
      end
    end
  end

  // Offer the command's write-back ahead of the flush
  assign cmd_wb_valid = (cmd_state_q == CMD_INV_WB) && !cmd_wb_started_q &&
                        entry_dirty[cmd_entry_q] && !entry_wb_busy[cmd_entry_q] &&
                        !entry_saving[cmd_entry_q] && !entry_filling[cmd_entry_q];
  assign flush_wb_valid = flush_pick_valid && flush_ok[flush_pick_entry];
  assign cmd_wb_entry = cmd_wb_valid ? cmd_entry_q : flush_pick_entry;

endmodule
