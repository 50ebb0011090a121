// Single-port RAM wrapper

module ppk_ram_sp #(
  parameter int unsigned WIDTH = 256,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              enable,
  input  logic              write,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  write_data,
  output logic [WIDTH-1:0]  read_data
);

`ifdef PPK_SRAM_MACROS
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_DEPTH = (DEPTH % 256 == 0) ? 256 : 64;
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096) && (WIDTH % MACRO_WIDTH == 0) &&
                             (DEPTH % MACRO_DEPTH == 0);
  localparam bit MAPPED = USE_MACRO;
`else
  localparam bit MAPPED = 1'b0;
`endif

`ifdef PPK_SRAM_MACROS
  if (MAPPED) begin : g_macro
    localparam int unsigned COLUMNS = WIDTH / MACRO_WIDTH;
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][WIDTH-1:0] row_data;
    logic [ROW_W-1:0]           row_q;
    logic [ROW_W-1:0]           row_select;

    if (ROWS > 1) begin : g_rows
      assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_select = '0;
    end

    // Remember the row for the read mux
    always_ff @(posedge clk) begin
      if (enable) begin
        row_q <= row_select;
      end
    end

    assign read_data = row_data[row_q];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic row_enable;
        assign row_enable = enable && (row_select == ROW_W'(row));
        if (MACRO_DEPTH == 256) begin : g_256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in  (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64
          fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in  (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end
`endif

  if (!MAPPED) begin : g_array
    logic [WIDTH-1:0] memory_q [DEPTH];

    // Registered read, write without read-through
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory_q[addr] <= write_data;
        end else begin
          read_data <= memory_q[addr];
        end
      end
    end
  end

endmodule
