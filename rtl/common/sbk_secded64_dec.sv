module sbk_secded64_dec
  import sbk_ecc_pkg::*;
(
    input  logic [      DATA_W-1:0] data,
    input  logic [DATA_CHECK_W-1:0] check,
    output logic [      DATA_W-1:0] data_corrected,
    output logic [DATA_CHECK_W-1:0] syndrome,
    output logic                    single_error,
    output logic                    double_error
);

  logic [DATA_CHECK_W-1:0] check_expected;
  logic [      DATA_W-1:0] data_flip;
  logic [DATA_CHECK_W-1:0] check_flip;

  sbk_secded64_enc u_enc (
      .data (data),
      .check(check_expected)
  );

  assign syndrome = check_expected ^ check;

  // locate a single flipped bit
  always_comb begin
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      data_flip[bit_index] = syndrome == DATA_COLUMNS[bit_index];
    end
    for (int row = 0; row < DATA_CHECK_W; row++) begin
      check_flip[row] = syndrome == DATA_CHECK_W'(1 << row);
    end
  end

  assign data_corrected = data ^ data_flip;
  assign single_error   = |{data_flip, check_flip};
  assign double_error   = |syndrome && !single_error;

endmodule
