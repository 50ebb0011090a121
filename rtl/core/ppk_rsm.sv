// Ruleset manager

module ppk_rsm
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot commands and status
    input  ppk_slot_cmd_t                csr_rsm_slot_cmd,
    output ppk_slot_status_t [SLOTS-1:0] rsm_all_slot_status,

    // Image reads
    output logic         rsm_axi_rd_req_valid,
    input  logic         axi_rsm_rd_req_ready,
    output ppk_rd_req_t  rsm_axi_rd_req,
    input  logic         axi_rsm_rd_resp_valid,
    output logic         rsm_axi_rd_resp_ready,
    input  ppk_rd_resp_t axi_rsm_rd_resp,

    // Verifier stores
    output logic                         rsm_verify_store_wr_valid,
    input  logic                         verify_rsm_store_wr_ready,
    output ppk_store_wr_t                rsm_verify_store_wr,
    output ppk_slot_layout_t [SLOTS-1:0] rsm_verify_layout,

    // Lane bank fills
    input  logic          [LANES-1:0] lane_rsm_fill_req_valid,
    output logic          [LANES-1:0] rsm_lane_fill_req_ready,
    input  ppk_fill_req_t [LANES-1:0] lane_rsm_fill_req,
    output logic          [LANES-1:0] rsm_lane_table_wr_valid,
    output ppk_table_wr_t             rsm_lane_table_wr,

    // Reference changes
    input ppk_slot_ref_t ring_rsm_ref_inc,
    input ppk_slot_ref_t result_rsm_ref_dec,
    input ppk_slot_ref_t ctx_rsm_ref_inc,
    input ppk_slot_ref_t ctx_rsm_ref_dec,

    output logic                  rsm_csr_load_error,
    output logic [AXI_ADDR_W-1:0] rsm_csr_error_addr,
    output logic                  rsm_csr_idle
);

  localparam int unsigned TABLE_WORDS = IMG_DECODE_BEATS + IMG_PREFILTER_BEATS +
                                        APPROX_LITS * IMG_APPROX_BEATS_PER_LIT;
  localparam int unsigned TABLE_DEPTH = SLOTS * TABLE_WORDS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned COUNT_W = 32;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [AXI_ADDR_W-1:0] addr;
    logic [31:0]           len;
  } load_cmd_t;

  localparam int unsigned LOAD_CMD_W = $bits(load_cmd_t);

  // Slot table
  ppk_slot_state_e  [          SLOTS-1:0]                  slot_state;
  logic             [          SLOTS-1:0][    EPOCH_W-1:0] slot_epoch;
  logic             [          SLOTS-1:0][    COUNT_W-1:0] slot_count;
  ppk_load_error_e  [          SLOTS-1:0]                  slot_error;
  logic                                                    load_accept;
  logic             [          SLOTS-1:0]                  slot_used;

  // Load queue and regions
  load_cmd_t                                               cmd_push;
  load_cmd_t                                               cmd_head;
  // One entry per loading slot, so the queue never refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    cmd_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    cmd_head_valid;
  // Occupancy is not needed beyond the valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [$clog2(SLOTS+1)-1:0]                  cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [          SLOTS-1:0][           31:0] lit_region_q;
  logic             [          SLOTS-1:0][           31:0] rule_region_q;

  // Loader
  logic                                                    load_start_ready;
  logic                                                    load_table_wr_valid;
  logic                                                    table_load_wr_ready;
  logic             [   TABLE_ADDR_W-1:0]                  load_table_wr_addr;
  logic             [         WORD_W-1:0]                  load_table_wr_data;
  logic                                                    load_done_valid;
  logic             [         SLOT_W-1:0]                  load_done_slot;
  ppk_load_error_e                                         load_done_error;
  logic             [               31:0]                  load_done_key;
  ppk_index_class_t [    LEN_CLASSES-1:0]                  load_done_index_class;
  logic                                                    load_busy;

  // Fill
  logic                                                    fill_table_rd_valid;
  logic             [   TABLE_ADDR_W-1:0]                  fill_table_rd_addr;
  logic             [         WORD_W-1:0]                  table_read_data;
  logic                                                    fill_busy;

  // Layout
  logic             [          SLOTS-1:0][           31:0] layout_key_q;
  ppk_index_class_t [          SLOTS-1:0][LEN_CLASSES-1:0] layout_class_q;

  ppk_rsm_slots #(
      .SLOT_COUNT(SLOTS),
      .COUNT_W   (COUNT_W)
  ) u_slots (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (csr_rsm_slot_cmd.valid),
      .cmd        (csr_rsm_slot_cmd.cmd),
      .cmd_slot   (csr_rsm_slot_cmd.slot),
      .load_accept(load_accept),
      .done_valid (load_done_valid),
      .done_slot  (load_done_slot),
      .done_error (load_done_error),
      .ring_inc   (ring_rsm_ref_inc),
      .ctx_inc    (ctx_rsm_ref_inc),
      .ctx_dec    (ctx_rsm_ref_dec),
      .result_dec (result_rsm_ref_dec),
      .slot_state (slot_state),
      .slot_epoch (slot_epoch),
      .slot_count (slot_count),
      .slot_error (slot_error)
  );

  // Queue accepted loads; one entry per slot, so it never fills
  assign cmd_push.slot = csr_rsm_slot_cmd.slot;
  assign cmd_push.addr = csr_rsm_slot_cmd.image_addr;
  assign cmd_push.len  = csr_rsm_slot_cmd.image_len;

  ppk_fifo #(
      .WIDTH(LOAD_CMD_W),
      .DEPTH(SLOTS)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_accept),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_push),
      .out_valid(cmd_head_valid),
      .out_ready(load_start_ready),
      .out_data (cmd_head),
      .count    (cmd_count)
  );

  // Capture regions as the load is accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lit_region_q  <= '0;
      rule_region_q <= '0;
    end else if (load_accept) begin
      lit_region_q[csr_rsm_slot_cmd.slot]  <= csr_rsm_slot_cmd.lit_region;
      rule_region_q[csr_rsm_slot_cmd.slot] <= csr_rsm_slot_cmd.rule_region;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_used[slot] = (slot_state[slot] != SLOT_FREE);
    end
  end

  ppk_rsm_load u_load (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rsm_load_start_valid     (cmd_head_valid),
      .load_rsm_start_ready     (load_start_ready),
      .rsm_load_start_slot      (cmd_head.slot),
      .rsm_load_start_addr      (cmd_head.addr),
      .rsm_load_start_len       (cmd_head.len),
      .rsm_load_lit_region      (lit_region_q),
      .rsm_load_rule_region     (rule_region_q),
      .rsm_load_slot_used       (slot_used),
      .rsm_axi_rd_req_valid     (rsm_axi_rd_req_valid),
      .axi_rsm_rd_req_ready     (axi_rsm_rd_req_ready),
      .rsm_axi_rd_req           (rsm_axi_rd_req),
      .axi_rsm_rd_resp_valid    (axi_rsm_rd_resp_valid),
      .rsm_axi_rd_resp_ready    (rsm_axi_rd_resp_ready),
      .axi_rsm_rd_resp          (axi_rsm_rd_resp),
      .rsm_verify_store_wr_valid(rsm_verify_store_wr_valid),
      .verify_rsm_store_wr_ready(verify_rsm_store_wr_ready),
      .rsm_verify_store_wr      (rsm_verify_store_wr),
      .load_table_wr_valid      (load_table_wr_valid),
      .table_load_wr_ready      (table_load_wr_ready),
      .load_table_wr_addr       (load_table_wr_addr),
      .load_table_wr_data       (load_table_wr_data),
      .load_rsm_done_valid      (load_done_valid),
      .load_rsm_done_slot       (load_done_slot),
      .load_rsm_done_error      (load_done_error),
      .load_rsm_done_key        (load_done_key),
      .load_rsm_done_index_class(load_done_index_class),
      .load_rsm_read_error      (rsm_csr_load_error),
      .load_rsm_error_addr      (rsm_csr_error_addr),
      .load_rsm_busy            (load_busy)
  );

  ppk_rsm_fill u_fill (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lane_rsm_fill_req_valid(lane_rsm_fill_req_valid),
      .rsm_lane_fill_req_ready(rsm_lane_fill_req_ready),
      .lane_rsm_fill_req      (lane_rsm_fill_req),
      .rsm_lane_table_wr_valid(rsm_lane_table_wr_valid),
      .rsm_lane_table_wr      (rsm_lane_table_wr),
      .fill_table_rd_valid    (fill_table_rd_valid),
      .fill_table_rd_addr     (fill_table_rd_addr),
      .table_fill_rd_data     (table_read_data),
      .fill_rsm_busy          (fill_busy)
  );

  // Fills own the table port; loads write in the gaps
  assign table_load_wr_ready = !fill_table_rd_valid;

  ppk_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk       (clk),
      .enable    (fill_table_rd_valid || load_table_wr_valid),
      .write     (!fill_table_rd_valid),
      .addr      (fill_table_rd_valid ? fill_table_rd_addr : load_table_wr_addr),
      .write_data(load_table_wr_data),
      .read_data (table_read_data)
  );

  // Record the layout of a loaded slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layout_key_q   <= '0;
      layout_class_q <= '0;
    end else if (load_done_valid && (load_done_error == LOAD_OK)) begin
      layout_key_q[load_done_slot]   <= load_done_key;
      layout_class_q[load_done_slot] <= load_done_index_class;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign rsm_all_slot_status[slot].state = slot_state[slot];
    assign rsm_all_slot_status[slot].epoch = slot_epoch[slot];
    assign rsm_all_slot_status[slot].count = slot_count[slot];
    assign rsm_all_slot_status[slot].error = slot_error[slot];
    assign rsm_verify_layout[slot].active = (slot_state[slot] == SLOT_ACTIVE) ||
                                            (slot_state[slot] == SLOT_DRAINING);
    assign rsm_verify_layout[slot].key = layout_key_q[slot];
    assign rsm_verify_layout[slot].lit_base = lit_region_q[slot][LIT_ADDR_W-1:0];
    assign rsm_verify_layout[slot].rule_base = rule_region_q[slot][RULE_ADDR_W-1:0];
    assign rsm_verify_layout[slot].index_class = layout_class_q[slot];
  end

  assign rsm_csr_idle = !load_busy && !cmd_head_valid && !fill_busy;

endmodule
