// Verifier index hash and fingerprints

module ppk_verify_hash
  import ppk_pkg::*;
(
    input logic                                     prefilter,
    input logic              [    BUCKETS-1:0]      buckets,
    input logic              [           31:0]      key,
    input ppk_verify_class_t [LEN_CLASSES-1:0]      index_class,
    input logic              [   FP_BYTES-1:0][7:0] folded,

    output logic [LEN_CLASSES-1:0]                  fired,
    output logic [ INDEX_REQS-1:0]                  req_valid,
    output logic [ INDEX_REQS-1:0][ LIT_ADDR_W-1:0] req_addr,
    output logic [ INDEX_REQS-1:0][STORE_BANKS-1:0] req_bank,
    output logic [   FP_COUNT-1:0][       FP_W-1:0] fp
);

  localparam int unsigned ROW_W = INDEX_ROWS_LOG2_MAX;
  localparam int unsigned LINE_W = LIT_ADDR_W - STORE_BANK_W;

  logic [FP_BYTES-1:0][7:0] mixed;
  logic [LEN_CLASSES-1:0][31:0] value;
  logic [LEN_CLASSES-1:0][ROW_W-1:0] row;
  logic [LEN_CLASSES-1:0][ROW_W-1:0] row_next;

  // Mix every byte with the key
  always_comb begin
    for (int back = 0; back < FP_BYTES; back++) begin
      mixed[back] = index_byte_mix(folded[back], 3'(back), key);
    end
  end

  // Fire the present classes that own a firing bucket
  always_comb begin
    for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
      fired[length_class] = prefilter && index_class[length_class].present &&
                            ((buckets & index_class[length_class].buckets) != '0);
    end
  end

  // Form each class's hash value from the last bytes
  assign value[LEN_CLASS_2] = {16'd0, folded[1], folded[0]};
  assign value[LEN_CLASS_3] = {8'd0, folded[2], folded[1], folded[0]};
  assign value[LEN_CLASS_MID] = {folded[3], folded[2], folded[1], folded[0]};
  assign value[LEN_CLASS_LONG] = index_long_value(
      {folded[3], folded[2], folded[1], folded[0]}, {mixed[7], mixed[6], mixed[5], mixed[4]}
  );

  // Hash each class to its row and the row after
  always_comb begin
    for (int length_class = 0; length_class < LEN_CLASSES; length_class++) begin
      row[length_class] = ROW_W'(index_hash(value[length_class], LEN_CLASS_W'(length_class), key)) &
          index_class[length_class].row_mask;
      row_next[length_class] = ROW_W'(row[length_class] + 1'b1) &
                               index_class[length_class].row_mask;
    end
  end

  // Split each row into its line and column, then place it in the region and its bank
  // The line shift is one-hot from the layout registers, so the split is an AND-OR and not a
  // shifter after the hash.
  always_comb begin
    logic              [       ROW_W-1:0] place_row;
    logic              [STORE_BANK_W-1:0] line_shift;
    logic              [      LINE_W-1:0] line;
    logic              [STORE_BANK_W-1:0] column;
    /* verilator lint_off UNUSEDSIGNAL */
    // The row mask, presence and buckets were used on the hash
    ppk_verify_class_t                    layout;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int req = 0; req < INDEX_REQS; req++) begin
      layout = index_class[req%LEN_CLASSES];
      place_row = (req < LEN_CLASSES) ? row[req%LEN_CLASSES] : row_next[req%LEN_CLASSES];
      line = '0;
      line_shift = layout.line_shift;
      for (int shift = 1; shift <= STORE_BANK_W; shift++) begin
        if (line_shift[shift-1]) begin
          line = line | LINE_W'(place_row >> shift);
        end
      end
      column = STORE_BANK_W'(place_row) & layout.column_mask;
      req_valid[req] = fired[req%LEN_CLASSES];
      req_addr[req] = layout.column_base + {line, column};
      req_bank[req] = STORE_BANKS'(1) << STORE_BANK_W'(layout.column_base[STORE_BANK_W-1:0] +
                                                       column);
    end
  end

  // Fingerprint the last four to eight bytes
  always_comb begin
    logic [FP_W-1:0] terms;
    terms = '0;
    for (int back = 0; back < FP_BYTES; back++) begin
      terms = terms ^ index_fp_term(mixed[back], 3'(back));
      if (back >= 3) begin
        fp[back-3] = index_fp_finish(terms, 4'(back + 1), key);
      end
    end
  end

endmodule
