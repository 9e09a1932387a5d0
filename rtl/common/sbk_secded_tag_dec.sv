module sbk_secded_tag_dec
  import sbk_ecc_pkg::*;
#(
    parameter int unsigned TAG_ENTRY_W = 31
) (
    input  logic [TAG_ENTRY_W-1:0] data,
    input  logic [TAG_CHECK_W-1:0] check,
    output logic [TAG_ENTRY_W-1:0] data_corrected,
    output logic [TAG_CHECK_W-1:0] syndrome,
    output logic                   single_error,
    output logic                   double_error
);

  logic [TAG_CHECK_W-1:0] check_expected;
  logic [TAG_ENTRY_W-1:0] data_flip;
  logic [TAG_CHECK_W-1:0] check_flip;

  sbk_secded_tag_enc #(
      .TAG_ENTRY_W(TAG_ENTRY_W)
  ) u_enc (
      .data (data),
      .check(check_expected)
  );

  assign syndrome = check_expected ^ check;

  // locate a single flipped bit
  always_comb begin
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      data_flip[bit_index] = syndrome == TAG_COLUMNS[bit_index];
    end
    for (int row = 0; row < TAG_CHECK_W; row++) begin
      check_flip[row] = syndrome == TAG_CHECK_W'(1 << row);
    end
  end

  assign data_corrected = data ^ data_flip;
  assign single_error   = |{data_flip, check_flip};
  assign double_error   = |syndrome && !single_error;

endmodule
