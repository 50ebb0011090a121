// RAM wrapper unit test

module tb_ppk_ram;

  localparam int unsigned CASES = 13;

  // Shapes of the design, then padded widths and odd row counts
  function automatic int unsigned case_width(int unsigned index);
    case (index)
      0, 1, 2, 3, 4, 6, 7, 10: return 256;
      5:                       return 255;
      8:                       return 512;
      9:                       return 576;
      11:                      return 60;
      default:                 return 250;
    endcase
  endfunction

  function automatic int unsigned case_depth(int unsigned index);
    case (index)
      0, 7:              return 64;
      1, 8, 9, 10, 12:   return 128;
      2, 5:              return 256;
      3:                 return 1024;
      4:                 return 2560;
      6:                 return 192;
      default:           return 100;
    endcase
  endfunction

  logic             clk;
  logic [CASES-1:0] done;
  int               checks [CASES];
  int               errors [CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < CASES; index++) begin : g_case
    tb_ppk_ram_check #(
      .TWO_PORT(index >= 7),
      .WIDTH   (case_width(index)),
      .DEPTH   (case_depth(index))
    ) u_check (
      .clk   (clk),
      .done  (done[index]),
      .checks(checks[index]),
      .errors(errors[index])
    );
  end

  initial begin
    int passed;
    int failed;

    // Wait for every shape, then count
    wait (&done);
    passed = 0;
    failed = 0;
    for (int index = 0; index < CASES; index++) begin
      if (errors[index] == 0 && checks[index] > 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
`ifdef PPK_SRAM_MACROS
    $display("ram unit: wrappers mapped to the macro models");
`else
    $display("ram unit: wrappers as arrays");
`endif
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $display("FAIL: ram unit");
    end
    $finish;
  end

endmodule
