// One-read one-write RAM wrapper

module ppk_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              read,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data,
  input  logic              write,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data
);

`ifdef PPK_SRAM_MACROS
  import ppk_macro_pkg::*;

  localparam int unsigned MACRO = best_macro(MACRO_1R1W, WIDTH, DEPTH);
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO_1R1W, MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO_1R1W, MACRO);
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

    logic [MACRO_ADDR_W-1:0]               macro_read_addr;
    logic [MACRO_ADDR_W-1:0]               macro_write_addr;
    logic [ROW_WIDTH-1:0]                  macro_write_data;
    logic [MUX_ROWS-1:0][ROW_WIDTH-1:0]    row_data;
    logic [ROW_W-1:0]                      read_row;
    logic [ROW_W-1:0]                      write_row;

    assign macro_read_addr = MACRO_ADDR_W'(read_addr);
    assign macro_write_addr = MACRO_ADDR_W'(write_addr);
    assign macro_write_data = ROW_WIDTH'(write_data);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign read_row = ROW_W'(read_addr >> MACRO_ADDR_W);
      assign write_row = ROW_W'(write_addr >> MACRO_ADDR_W);

      // Remember the row of a read for the read mux
      always_ff @(posedge clk) begin
        if (read) begin
          read_row_q <= read_row;
        end
      end

      assign read_data = WIDTH'(row_data[read_row_q]);
    end else begin : g_one_row
      assign read_row = '0;
      assign write_row = '0;
      assign read_data = WIDTH'(row_data[0]);
    end

    // Tie off the rows past the last macro
    for (genvar row = ROWS; row < MUX_ROWS; row++) begin : g_unused_row
      assign row_data[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read = read && (read_row == ROW_W'(row));
      assign row_write = write && (write_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_write_data;
        logic [MACRO_WIDTH-1:0] tile_read_data;

        assign tile_write_data = macro_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = tile_read_data;

        case (MACRO)
          0: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(tile_read_data),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          1: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(tile_read_data),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          2: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(tile_read_data),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({MACRO_WIDTH{1'b1}})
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
      assign memory_read = memory_q[read_addr];
    end else begin : g_guarded_read
      assign memory_read = (read_addr < ADDR_W'(DEPTH)) ? memory_q[read_addr] : '0;
    end

    // Registered read; a read of the address being written returns old data
    always_ff @(posedge clk) begin
      if (write) begin
        memory_q[write_addr] <= write_data;
      end
      if (read) begin
        read_data <= memory_read;
      end
    end
  end

endmodule
