// Lane byte decoder

module ppk_decode
  import ppk_pkg::*;
(
    input logic clk,

    // Table writes
    input logic          table_wr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The last flag marks the end of a fill, which the lane control tracks
    input ppk_table_wr_t table_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scan lookups, entries one cycle after the enabled cycle
    input  logic                                    lookup_enable,
    input  logic                                    lookup_bank,
    input  logic              [LANE_BYTES-1:0][7:0] lookup_bytes,
    output logic                                    lookup_blocked,
    output ppk_decode_entry_t [LANE_BYTES-1:0]      lookup_entry,

    // Tail folding
    input  logic                       fold_bank,
    input  logic [LANE_BYTES-1:0][7:0] fold_bytes,
    output logic [LANE_BYTES-1:0][7:0] fold_folded
);

  localparam int unsigned ENTRIES_PER_WORD = WORD_W / 64;
  localparam int unsigned WORD_ADDR_W = $clog2(IMG_DECODE_BEATS);
  localparam int unsigned SELECT_W = $clog2(ENTRIES_PER_WORD);

  logic [       1:0]                             bank_write;
  logic [       1:0]                             bank_enable;
  logic [       1:0][LANE_BYTES-1:0][WORD_W-1:0] bank_word;
  logic                                          bank_q;
  logic [       1:0][LANE_BYTES-1:0][       7:0] fold_read;
  logic [WORD_W-1:0]                             table_data;

  // Decode the write port
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write[bank] = table_wr_valid && (table_wr.table_id == TABLE_DECODE) &&
                         (table_wr.bank == bank[0]);
      bank_enable[bank] = bank_write[bank] || (lookup_enable && (lookup_bank == bank[0]));
    end
  end

  // A single-port copy cannot read while it is written, so the scan waits that cycle
  assign lookup_blocked = bank_write[lookup_bank];

  // Keep one copy per byte position in each bank
  for (genvar copy = 0; copy < LANE_BYTES; copy++) begin : g_copy
    logic [         7:0] lookup_byte;
    logic [  WORD_W-1:0] word;
    logic [SELECT_W-1:0] select_q;

    assign lookup_byte = lookup_bytes[copy];

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic [WORD_ADDR_W-1:0] address;

      assign address = bank_write[bank] ? table_wr.addr[WORD_ADDR_W-1:0] : lookup_byte[7:SELECT_W];

      ppk_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(IMG_DECODE_BEATS)
      ) u_table (
          .clk       (clk),
          .enable    (bank_enable[bank]),
          .write     (bank_write[bank]),
          .addr      (address),
          .write_data(table_wr.data),
          .read_data (bank_word[bank][copy])
      );
    end

    // Remember the entry select and pick the entry out of its word
    always_ff @(posedge clk) begin
      if (lookup_enable) begin
        select_q <= lookup_byte[SELECT_W-1:0];
      end
    end

    assign word = bank_q ? bank_word[1][copy] : bank_word[0][copy];
    assign lookup_entry[copy] = word[64*select_q+:64];
  end

  always_ff @(posedge clk) begin
    if (lookup_enable) begin
      bank_q <= lookup_bank;
    end
  end

  // Mirror the folded values in flops for tail folding
  assign table_data = table_wr.data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_fold
    logic [7:0] fold_q[256];

    always_ff @(posedge clk) begin
      if (bank_write[bank]) begin
        for (int entry = 0; entry < ENTRIES_PER_WORD; entry++) begin
          fold_q[{table_wr.addr[WORD_ADDR_W-1:0], SELECT_W'(entry)}] <= table_data[64*entry+16+:8];
        end
      end
    end

    for (genvar copy = 0; copy < LANE_BYTES; copy++) begin : g_read
      assign fold_read[bank][copy] = fold_q[fold_bytes[copy]];
    end
  end

  assign fold_folded = fold_bank ? fold_read[1] : fold_read[0];

endmodule
