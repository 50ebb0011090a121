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
  localparam int unsigned MACRO_COUNT = 15;

  // Look up the depth, width and area (0.01 um2 units) of a candidate macro
  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0 : return 256;  // fakeram7_256x256
      1 : return 64;  // fakeram7_64x256
      2 : return 128;  // fakeram7_128x64
      3 : return 2048;  // fakeram7_2048x39
      4 : return 256;  // fakeram7_256x32
      5 : return 256;  // fakeram7_256x34
      6 : return 64;  // fakeram7_64x21
      7 : return 64;  // fakeram7_64x25
      8 : return 64;  // fakeram7_64x28
      9 : return 256;  // fakeram_256x128
      10: return 256;  // fakeram_256x64
      11: return 32;  // fakeram_32x46
      12: return 512;  // fakeram_512x8
      13: return 64;  // fakeram_64x20
      14: return 64;  // fakeram_64x22
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0 : return 256;
      1 : return 256;
      2 : return 64;
      3 : return 39;
      4 : return 32;
      5 : return 34;
      6 : return 21;
      7 : return 25;
      8 : return 28;
      9 : return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      14: return 22;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned index);
    case (index)
      0 : return 279300;
      1 : return 155610;
      2 : return 36115;
      3 : return 338698;
      4 : return 35112;
      5 : return 37506;
      6 : return 6171;
      7 : return 7866;
      8 : return 8778;
      9 : return 140448;
      10: return 70224;
      11: return 6810;
      12: return 17556;
      13: return 5958;
      14: return 6597;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  // Pick the macro that leaves the fewest unused bits, then the least area,
  // then the fewest tiles
  function automatic int unsigned best_macro();
    int unsigned     columns;
    int unsigned     rows;
    longint unsigned tiles;
    longint unsigned waste;
    longint unsigned area;
    longint unsigned best_waste;
    longint unsigned best_area;
    longint unsigned best_tiles;
    int unsigned     best;

    best = 0;
    best_waste = '1;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned index = 0; index < MACRO_COUNT; index++) begin
      columns = (WIDTH + macro_width(index) - 1) / macro_width(index);
      rows = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
      tiles = 64'(columns) * 64'(rows);
      waste = tiles * 64'(macro_depth(index)) * 64'(macro_width(index)) - 64'(WIDTH) * 64'(DEPTH);
      area = tiles * 64'(macro_area(index));
      if ((waste < best_waste) ||
          (waste == best_waste && area < best_area) ||
          (waste == best_waste && area == best_area && tiles < best_tiles)) begin
        best = index;
        best_waste = waste;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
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
