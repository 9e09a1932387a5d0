module sbk_secded64_enc
  import sbk_ecc_pkg::*;
(
    input  logic [      DATA_W-1:0] data,
    output logic [DATA_CHECK_W-1:0] check
);

  always_comb begin
    for (int row = 0; row < DATA_CHECK_W; row++) begin
      check[row] = ^(data & DATA_ROWS[row]);
    end
  end

endmodule
