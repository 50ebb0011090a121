// Lane shift-or prefilter

module ppk_prefilter
  import ppk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table writes
    input logic          table_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The last flag marks the end of a fill, which the lane control tracks
    input ppk_table_wr_t table_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Mask reads of the index stage
    input  logic                       lookup_enable,
    input  logic                       lookup_bank,
    input  logic [LANE_BYTES-1:0][7:0] lookup_index,
    output logic                       lookup_blocked,

    // Shift stage, one cycle behind the enabled read
    input  logic                               step_enable,
    input  logic                               step_restart,
    input  logic [           2:0]              step_count,
    output logic [LANE_BYTES-1:0][BUCKETS-1:0] step_fire
);

  localparam int unsigned MASK_W = BUCKETS * SHIFT_DEPTH;
  localparam int unsigned MASKS_PER_WORD = WORD_W / MASK_W;
  localparam int unsigned WORD_ADDR_W = $clog2(IMG_PREFILTER_BEATS);
  localparam int unsigned SELECT_W = $clog2(MASKS_PER_WORD);

  typedef logic [BUCKETS-1:0][SHIFT_DEPTH-1:0] ppk_shift_state_t;

  logic             [           1:0]                             bank_write;
  logic             [           1:0]                             bank_enable;
  logic             [           1:0][LANE_BYTES-1:0][WORD_W-1:0] bank_word;
  logic                                                          bank_q;
  logic             [LANE_BYTES-1:0][    MASK_W-1:0]             mask;
  ppk_shift_state_t                                              state_q;
  ppk_shift_state_t                                              state_next;

  // Decode the write port
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = table_wr_valid && (table_wr.table_id == TABLE_PREFILTER) &&
                         (table_wr.bank == bank[0]);
      bank_enable[bank] = bank_write[bank] || (lookup_enable && (lookup_bank == bank[0]));
    end
  end

  assign lookup_blocked = bank_write[lookup_bank];

  // Keep one copy per byte position in each bank
  for (genvar copy = 0; copy < LANE_BYTES; copy++) begin : g_copy
    logic [         7:0] index;
    logic [  WORD_W-1:0] word;
    logic [SELECT_W-1:0] select_q;

    assign index = lookup_index[copy];

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic [WORD_ADDR_W-1:0] address;

      assign address = bank_write[bank] ? table_wr.addr[WORD_ADDR_W-1:0] : index[7:SELECT_W];

      ppk_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(IMG_PREFILTER_BEATS)
      ) u_table (
          .clk       (clk),
          .enable    (bank_enable[bank]),
          .write     (bank_write[bank]),
          .addr      (address),
          .write_data(table_wr.data),
          .read_data (bank_word[bank][copy])
      );
    end

    // Remember the mask select and pick the mask out of its word
    always_ff @(posedge clk) begin
      if (lookup_enable) begin
        select_q <= index[SELECT_W-1:0];
      end
    end

    assign word = bank_q ? bank_word[1][copy] : bank_word[0][copy];
    assign mask[copy] = word[MASK_W*select_q+:MASK_W];
  end

  always_ff @(posedge clk) begin
    if (lookup_enable) begin
      bank_q <= lookup_bank;
    end
  end

  // Step the bucket states over the valid positions
  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_bucket
    logic [LANE_BYTES-1:0][SHIFT_DEPTH-1:0] bucket_mask;
    logic [LANE_BYTES-1:0]                  bucket_fire;

    for (genvar position = 0; position < LANE_BYTES; position++) begin : g_position
      assign bucket_mask[position] = mask[position][SHIFT_DEPTH*bucket+:SHIFT_DEPTH];
      assign step_fire[position][bucket] = bucket_fire[position];
    end

    always_comb begin
      logic [SHIFT_DEPTH-1:0] state;
      state = step_restart ? '0 : state_q[bucket];
      for (int position = 0; position < LANE_BYTES; position++) begin
        bucket_fire[position] = 1'b0;
        if (3'(position) < step_count) begin
          state = {state[SHIFT_DEPTH-2:0], 1'b0} | bucket_mask[position];
          bucket_fire[position] = !state[SHIFT_DEPTH-1];
        end
      end
      state_next[bucket] = state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (step_enable) begin
      state_q <= state_next;
    end
  end

endmodule
