module codec_formal
  import sbk_ecc_pkg::*;
(
    input logic [DATA_W-1:0] data,
    input logic              poison
);

  logic [DATA_CHECK_W-1:0] check;
  logic [      DATA_W-1:0] corrected;
  logic [DATA_CHECK_W-1:0] syndrome;
  logic                    single_error;
  logic                    double_error;

  // stored form from the code table
  always_comb begin
    for (int row = 0; row < DATA_CHECK_W; row++) begin
      check[row] = ^(data & DATA_ROWS[row]);
    end
    if (poison) check = check ^ DATA_POISON_FLIP;
  end

  sbk_secded64_dec u_dec (
      .data          (data),
      .check         (check),
      .data_corrected(corrected),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error)
  );

  // a stored word decodes to itself, and a poisoned one as uncorrectable
  always_comb begin
    assert (corrected == data);
    assert (!single_error);
    assert (double_error == poison);
  end

endmodule
