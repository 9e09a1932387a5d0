module sbk_secded_tag_enc
  import sbk_ecc_pkg::*;
#(
    parameter int unsigned TAG_ENTRY_W = 31
) (
    input  logic [TAG_ENTRY_W-1:0] data,
    output logic [TAG_CHECK_W-1:0] check
);

  if (TAG_ENTRY_W < 1 || TAG_ENTRY_W > TAG_ENTRY_W_MAX) begin : g_width_check
    $error("sbk_secded_tag_enc: TAG_ENTRY_W must be 1 to %0d", TAG_ENTRY_W_MAX);
  end

  always_comb begin
    for (int row = 0; row < TAG_CHECK_W; row++) begin
      check[row] = ^(data & TAG_ROWS[row][TAG_ENTRY_W-1:0]);
    end
  end

endmodule
