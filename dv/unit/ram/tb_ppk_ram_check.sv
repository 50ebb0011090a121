// RAM wrapper check against an array model

module tb_ppk_ram_check #(
  parameter bit          TWO_PORT = 1'b0,
  parameter int unsigned WIDTH = 256,
  parameter int unsigned DEPTH = 256,
  parameter int unsigned CYCLES = 4000,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic clk,
  output logic done,
  output int   checks,
  output int   errors
);

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic              read;
  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0]  write_data;
  logic [WIDTH-1:0]  read_data;

  logic [WIDTH-1:0]  model [DEPTH];
  bit                written [DEPTH];
  logic [WIDTH-1:0]  expected;
  bit                expected_known;

  if (TWO_PORT) begin : g_1r1w
    ppk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk       (clk),
      .read      (read),
      .read_addr (read_addr),
      .read_data (read_data),
      .write     (write),
      .write_addr(write_addr),
      .write_data(write_data)
    );
  end else begin : g_sp
    ppk_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    done = 1'b0;
    checks = 0;
    errors = 0;
    expected_known = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    read = 1'b0;
    addr = '0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Drive a random access away from the edge
      @(negedge clk);
      enable = ($urandom_range(3) != 0);
      write = ($urandom_range(1) == 0);
      read = ($urandom_range(3) != 0);
      addr = random_addr();
      read_addr = random_addr();
      write_addr = ($urandom_range(3) == 0) ? read_addr : random_addr();
      write_data = random_word();

      // Update the model as the edge does
      @(posedge clk);
      if (TWO_PORT) begin
        if (read) begin
          expected = model[read_addr];
          expected_known = written[read_addr];
        end
        if (write) begin
          model[write_addr] = write_data;
          written[write_addr] = 1'b1;
        end
      end else if (enable) begin
        if (write) begin
          model[addr] = write_data;
          written[addr] = 1'b1;
        end else begin
          expected = model[addr];
          expected_known = written[addr];
        end
      end

      // Compare the registered read
      #1;
      if (expected_known) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR: %m cycle %0d read %h, expected %h", cycle, read_data, expected);
          end
        end
      end
    end
    done = 1'b1;
  end

endmodule
