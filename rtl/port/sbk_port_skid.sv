module sbk_port_skid #(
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

  logic             main_valid;
  logic [WIDTH-1:0] main_data;
  logic             spare_valid;
  logic [WIDTH-1:0] spare_data;
  logic             main_free;

  assign in_ready  = !spare_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;
  assign main_free = !main_valid || out_ready;

  // occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (main_free) begin
      main_valid  <= spare_valid || in_valid;
      spare_valid <= 1'b0;
    end else begin
      spare_valid <= spare_valid || in_valid;
    end
  end

  // payload
  always_ff @(posedge clk) begin
    if (main_free) begin
      if (spare_valid) begin
        main_data <= spare_data;
      end else if (in_valid) begin
        main_data <= in_data;
      end
    end else if (in_valid && !spare_valid) begin
      spare_data <= in_data;
    end
  end

endmodule
