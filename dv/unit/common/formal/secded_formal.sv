module secded_formal
  import sbk_ecc_pkg::*;
(
    input logic [DATA_W-1:0] data,
    input logic [      30:0] tag31,
    input logic [      32:0] tag33,
    input logic [       7:0] first,
    input logic [       7:0] second
);

  localparam int unsigned CODE_W = DATA_W + DATA_CHECK_W;

  // data word code
  logic [DATA_CHECK_W-1:0] check;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] single_flip;
  logic [CODE_W-1:0] double_flip;
  logic [CODE_W-1:0] single_code;
  logic [CODE_W-1:0] double_code;
  logic [DATA_W-1:0] single_data;
  logic single_single;
  logic single_double;
  logic [DATA_CHECK_W-1:0] single_syndrome;
  logic [DATA_W-1:0] double_data;
  logic double_single;
  logic double_double;
  logic [DATA_CHECK_W-1:0] double_syndrome;
  logic [DATA_W-1:0] clean_data;
  logic clean_single;
  logic clean_double;
  logic [DATA_CHECK_W-1:0] clean_syndrome;
  logic [DATA_W-1:0] poison_data;
  logic poison_single;
  logic poison_double;
  logic [DATA_CHECK_W-1:0] poison_syndrome;

  sbk_secded64_enc u_enc (
      .data (data),
      .check(check)
  );

  assign code        = {check, data};
  assign single_flip = CODE_W'(1) << first;
  assign double_flip = (CODE_W'(1) << first) | (CODE_W'(1) << second);
  assign single_code = code ^ single_flip;
  assign double_code = code ^ double_flip;

  sbk_secded64_dec u_clean (
      .data          (data),
      .check         (check),
      .data_corrected(clean_data),
      .syndrome      (clean_syndrome),
      .single_error  (clean_single),
      .double_error  (clean_double)
  );

  sbk_secded64_dec u_single (
      .data          (single_code[DATA_W-1:0]),
      .check         (single_code[CODE_W-1:DATA_W]),
      .data_corrected(single_data),
      .syndrome      (single_syndrome),
      .single_error  (single_single),
      .double_error  (single_double)
  );

  sbk_secded64_dec u_double (
      .data          (double_code[DATA_W-1:0]),
      .check         (double_code[CODE_W-1:DATA_W]),
      .data_corrected(double_data),
      .syndrome      (double_syndrome),
      .single_error  (double_single),
      .double_error  (double_double)
  );

  sbk_secded64_dec u_poison (
      .data          (data),
      .check         (check ^ DATA_POISON_FLIP),
      .data_corrected(poison_data),
      .syndrome      (poison_syndrome),
      .single_error  (poison_single),
      .double_error  (poison_double)
  );

  // tag entry codes at 31 and 33 bits
  logic [TAG_CHECK_W-1:0] check31;
  logic [TAG_CHECK_W-1:0] check33;
  logic [37:0] code31;
  logic [39:0] code33;
  logic [37:0] single31;
  logic [37:0] double31;
  logic [39:0] single33;
  logic [39:0] double33;
  logic [30:0] single31_data;
  logic [32:0] single33_data;
  logic [30:0] unused31_data;
  logic [32:0] unused33_data;
  logic [TAG_CHECK_W-1:0] unused31_syndrome;
  logic [TAG_CHECK_W-1:0] unused33_syndrome;
  logic [TAG_CHECK_W-1:0] poison31_syndrome;
  logic [TAG_CHECK_W-1:0] poison33_syndrome;
  logic [TAG_CHECK_W-1:0] single31_syndrome;
  logic [TAG_CHECK_W-1:0] single33_syndrome;
  logic [1:0] single31_flags;
  logic [1:0] double31_flags;
  logic [1:0] poison31_flags;
  logic [1:0] single33_flags;
  logic [1:0] double33_flags;
  logic [1:0] poison33_flags;

  sbk_secded_tag_enc #(
      .TAG_ENTRY_W(31)
  ) u_enc31 (
      .data (tag31),
      .check(check31)
  );

  sbk_secded_tag_enc #(
      .TAG_ENTRY_W(33)
  ) u_enc33 (
      .data (tag33),
      .check(check33)
  );

  assign code31   = {check31, tag31};
  assign code33   = {check33, tag33};
  assign single31 = code31 ^ (38'(1) << first);
  assign double31 = code31 ^ (38'(1) << first) ^ (38'(1) << second);
  assign single33 = code33 ^ (40'(1) << first);
  assign double33 = code33 ^ (40'(1) << first) ^ (40'(1) << second);

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(31)
  ) u_single31 (
      .data          (single31[30:0]),
      .check         (single31[37:31]),
      .data_corrected(single31_data),
      .syndrome      (single31_syndrome),
      .single_error  (single31_flags[0]),
      .double_error  (single31_flags[1])
  );

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(31)
  ) u_double31 (
      .data          (double31[30:0]),
      .check         (double31[37:31]),
      .data_corrected(unused31_data),
      .syndrome      (unused31_syndrome),
      .single_error  (double31_flags[0]),
      .double_error  (double31_flags[1])
  );

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(31)
  ) u_poison31 (
      .data          (tag31),
      .check         (check31 ^ TAG_POISON_FLIP),
      .data_corrected(),
      .syndrome      (poison31_syndrome),
      .single_error  (poison31_flags[0]),
      .double_error  (poison31_flags[1])
  );

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(33)
  ) u_single33 (
      .data          (single33[32:0]),
      .check         (single33[39:33]),
      .data_corrected(single33_data),
      .syndrome      (single33_syndrome),
      .single_error  (single33_flags[0]),
      .double_error  (single33_flags[1])
  );

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(33)
  ) u_double33 (
      .data          (double33[32:0]),
      .check         (double33[39:33]),
      .data_corrected(unused33_data),
      .syndrome      (unused33_syndrome),
      .single_error  (double33_flags[0]),
      .double_error  (double33_flags[1])
  );

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(33)
  ) u_poison33 (
      .data          (tag33),
      .check         (check33 ^ TAG_POISON_FLIP),
      .data_corrected(),
      .syndrome      (poison33_syndrome),
      .single_error  (poison33_flags[0]),
      .double_error  (poison33_flags[1])
  );

  // properties for every data value and every pair of bit positions
  always_comb begin
    assume (first < 8'(CODE_W) && second < 8'(CODE_W));
    assert (!clean_single && !clean_double && clean_data == data && clean_syndrome == '0);
    assert (single_single && !single_double && single_data == data && single_syndrome != '0);
    if (first != second) begin
      assert (!double_single && double_double && double_syndrome != '0);
    end
    assert (!poison_single && poison_double && poison_syndrome == DATA_POISON_FLIP);
    assert (poison_data == data);

    if (first < 8'd38 && second < 8'd38) begin
      assert (single31_flags == 2'b01 && single31_data == tag31 && single31_syndrome != '0);
      if (first != second) begin
        assert (double31_flags == 2'b10);
      end
    end
    assert (poison31_flags == 2'b10 && poison31_syndrome == TAG_POISON_FLIP);

    if (first < 8'd40 && second < 8'd40) begin
      assert (single33_flags == 2'b01 && single33_data == tag33 && single33_syndrome != '0);
      if (first != second) begin
        assert (double33_flags == 2'b10);
      end
    end
    assert (poison33_flags == 2'b10 && poison33_syndrome == TAG_POISON_FLIP);
  end

endmodule
