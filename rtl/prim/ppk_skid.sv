// Skid buffer, registered valid and ready

module ppk_skid #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;
  logic             main_load;
  logic             spare_load;

  assign in_ready = !spare_valid_q;
  assign out_valid = main_valid_q;
  assign out_data = main_data_q;
  assign main_load = !main_valid_q || out_ready;
  assign spare_load = in_valid && in_ready && main_valid_q && !out_ready;

  // Track occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid_q <= spare_valid_q || (in_valid && in_ready);
      end
      if (spare_load) begin
        spare_valid_q <= 1'b1;
      end else if (main_load) begin
        spare_valid_q <= 1'b0;
      end
    end
  end

  // Move data
  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data;
    end
    if (spare_load) begin
      spare_data_q <= in_data;
    end
  end

endmodule
