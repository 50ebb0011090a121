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
  import ppk_macro_pkg::*;

  localparam int unsigned MACRO = best_macro(MACRO_SP, WIDTH, DEPTH);
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO_SP, MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO_SP, MACRO);
  localparam bit MAPPED = (WIDTH * DEPTH > 4096);
`else
  localparam bit MAPPED = 1'b0;
`endif

`ifdef PPK_SRAM_MACROS
  if (MAPPED) begin : g_macro
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_WIDTH = COLUMNS * MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned MUX_ROWS = 2**$clog2(ROWS);

    logic [MACRO_ADDR_W-1:0]               macro_addr;
    logic [ROW_WIDTH-1:0]                  macro_write_data;
    logic [MUX_ROWS-1:0][ROW_WIDTH-1:0]    row_data;
    logic [ROW_W-1:0]                      row_select;

    assign macro_addr = MACRO_ADDR_W'(addr);
    assign macro_write_data = ROW_WIDTH'(write_data);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] row_q;

      assign row_select = ROW_W'(addr >> MACRO_ADDR_W);

      // Remember the row of a read for the read mux
      // A write leaves the row alone, so the read data holds as in the array.
      always_ff @(posedge clk) begin
        if (enable && !write) begin
          row_q <= row_select;
        end
      end

      assign read_data = WIDTH'(row_data[row_q]);
    end else begin : g_one_row
      assign row_select = '0;
      assign read_data = WIDTH'(row_data[0]);
    end

    // Tie off the rows past the last macro
    for (genvar row = ROWS; row < MUX_ROWS; row++) begin : g_unused_row
      assign row_data[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_write_data;
        logic [MACRO_WIDTH-1:0] tile_read_data;

        assign tile_write_data = macro_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

        case (MACRO)
          0: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          1: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          2: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          3: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          4: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          5: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          6: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          7: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          8: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          9: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          10: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          11: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          12: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          13: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          14: begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (tile_write_data),
              .rd_out (tile_read_data)
            );
          end
          default: begin : g_none
            assign tile_read_data = '0;
          end
        endcase
      end
    end
  end
`endif

  if (!MAPPED) begin : g_array
    logic [WIDTH-1:0] memory_q [DEPTH];
    logic [WIDTH-1:0] memory_read;

    // Guard the read where the depth leaves addresses unused
    if (DEPTH == 2**ADDR_W) begin : g_read
      assign memory_read = memory_q[addr];
    end else begin : g_guarded_read
      assign memory_read = (addr < ADDR_W'(DEPTH)) ? memory_q[addr] : '0;
    end

    // Registered read, write without read-through
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory_q[addr] <= write_data;
        end else begin
          read_data <= memory_read;
        end
      end
    end
  end

endmodule
