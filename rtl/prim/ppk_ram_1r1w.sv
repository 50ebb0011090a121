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
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : 64;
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
    logic [ROW_W-1:0]           read_row_q;
    logic [ROW_W-1:0]           read_row;
    logic [ROW_W-1:0]           write_row;

    if (ROWS > 1) begin : g_rows
      assign read_row = read_addr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = write_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign read_row = '0;
      assign write_row = '0;
    end

    // Remember the row for the read mux
    always_ff @(posedge clk) begin
      if (read) begin
        read_row_q <= read_row;
      end
    end

    assign read_data = row_data[read_row_q];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read && (read_row == ROW_W'(row))),
            .raddr_in (read_addr[MACRO_ADDR_W-1:0]),
            .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write && (write_row == ROW_W'(row))),
            .waddr_in (write_addr[MACRO_ADDR_W-1:0]),
            .wdata_in (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read && (read_row == ROW_W'(row))),
            .raddr_in (read_addr[MACRO_ADDR_W-1:0]),
            .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write && (write_row == ROW_W'(row))),
            .waddr_in (write_addr[MACRO_ADDR_W-1:0]),
            .wdata_in (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end
`endif

  if (!MAPPED) begin : g_array
    logic [WIDTH-1:0] memory_q [DEPTH];

    // Registered read; a read of the address being written returns old data
    always_ff @(posedge clk) begin
      if (write) begin
        memory_q[write_addr] <= write_data;
      end
      if (read) begin
        read_data <= memory_q[read_addr];
      end
    end
  end

endmodule
