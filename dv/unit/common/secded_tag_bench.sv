module secded_tag_bench #(
    parameter int unsigned TAG_ENTRY_W = 31,
    parameter int unsigned RANDOM_WORDS = 200,
    parameter bit CHECK_BALANCE = 1'b1
) (
    output logic        done,
    output int unsigned errors
);
  import sbk_ecc_pkg::*;

  localparam int unsigned CODE_W = TAG_ENTRY_W + TAG_CHECK_W;

  logic        [TAG_ENTRY_W-1:0] encode_data;
  logic        [TAG_CHECK_W-1:0] encode_check;
  logic        [TAG_ENTRY_W-1:0] decode_data;
  logic        [TAG_CHECK_W-1:0] decode_check;
  logic        [TAG_ENTRY_W-1:0] corrected;
  logic        [TAG_CHECK_W-1:0] syndrome;
  logic                          single_error;
  logic                          double_error;
  int unsigned                   decodes;

  sbk_secded_tag_enc #(
      .TAG_ENTRY_W(TAG_ENTRY_W)
  ) u_enc (
      .data (encode_data),
      .check(encode_check)
  );

  sbk_secded_tag_dec #(
      .TAG_ENTRY_W(TAG_ENTRY_W)
  ) u_dec (
      .data          (decode_data),
      .check         (decode_check),
      .data_corrected(corrected),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error)
  );

  // reference columns from the construction rule
  logic [TAG_CHECK_W-1:0] reference_column[TAG_ENTRY_W_MAX+TAG_CHECK_W];

  function automatic bit held_back(logic [TAG_CHECK_W-1:0] column);
    return column inside {7'b000_0111, 7'b001_1001, 7'b010_1010, 7'b101_0100};
  endfunction

  initial begin
    logic [TAG_CHECK_W-1:0] weight3[$];
    int index;
    for (int first = 0; first < 7; first++) begin
      for (int second = first + 1; second < 7; second++) begin
        for (int third = second + 1; third < 7; third++) begin
          weight3.push_back(7'((1 << first) | (1 << second) | (1 << third)));
        end
      end
    end
    index = 0;
    foreach (weight3[position]) begin
      if (!held_back(weight3[position])) begin
        reference_column[index] = weight3[position];
        index++;
      end
    end
    foreach (weight3[position]) begin
      if (held_back(weight3[position])) begin
        reference_column[index] = weight3[position];
        index++;
      end
    end
    for (int first = 0; first < 7; first++) begin
      for (int second = first + 1; second < 7; second++) begin
        reference_column[index] = ~7'((1 << first) | (1 << second));
        index++;
      end
    end
    reference_column[index] = '1;
  end

  function automatic logic [TAG_CHECK_W-1:0] reference_check(logic [TAG_ENTRY_W-1:0] data);
    logic [TAG_CHECK_W-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      if (data[bit_index]) begin
        check ^= reference_column[bit_index];
      end
    end
    return check;
  endfunction

  function automatic logic [TAG_CHECK_W-1:0] code_column(int position);
    return (position < TAG_ENTRY_W) ? reference_column[position] :
        TAG_CHECK_W'(1 << (position - TAG_ENTRY_W));
  endfunction

  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int unsigned ERROR_LIMIT = 10;

  task automatic fail(string message);
    errors++;
    $display("ERROR: tag %0d bits: %s", TAG_ENTRY_W, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "FAIL tag %0d bits: stopped at %0d errors", TAG_ENTRY_W, errors);
    end
  endtask

  task automatic decode(logic [CODE_W-1:0] code);
    {decode_check, decode_data} = code;
    #1;
    decodes++;
  endtask

  // matrix shape seen through the encoder
  task automatic check_matrix();
    logic [TAG_CHECK_W-1:0] column[TAG_ENTRY_W];
    int row_weight[TAG_CHECK_W];
    int lightest;
    int heaviest;
    for (int row = 0; row < TAG_CHECK_W; row++) begin
      row_weight[row] = 0;
    end
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      encode_data = TAG_ENTRY_W'(1) << bit_index;
      #1;
      column[bit_index] = encode_check;
      if (encode_check != reference_column[bit_index]) begin
        fail($sformatf(
             "column %0d is %b, expected %b", bit_index, encode_check, reference_column[bit_index]
             ));
      end
      if ($countones(encode_check) % 2 != 1 || $countones(encode_check) < 3) begin
        fail($sformatf("column %0d has weight %0d", bit_index, $countones(encode_check)));
      end
      for (int other = 0; other < bit_index; other++) begin
        if (column[other] == encode_check) begin
          fail($sformatf("columns %0d and %0d are equal", other, bit_index));
        end
      end
      for (int row = 0; row < TAG_CHECK_W; row++) begin
        row_weight[row] += int'(encode_check[row]);
      end
    end
    lightest = row_weight[0];
    heaviest = row_weight[0];
    for (int row = 1; row < TAG_CHECK_W; row++) begin
      lightest = (row_weight[row] < lightest) ? row_weight[row] : lightest;
      heaviest = (row_weight[row] > heaviest) ? row_weight[row] : heaviest;
    end
    if (CHECK_BALANCE && heaviest - lightest > 1) begin
      fail($sformatf("rows cover %0d to %0d data bits", lightest, heaviest));
    end
  endtask

  // every single and double error of one entry
  task automatic check_word(logic [TAG_ENTRY_W-1:0] data);
    logic [CODE_W-1:0] code;
    encode_data = data;
    #1;
    if (encode_check != reference_check(data)) begin
      fail($sformatf(
           "check bits of %h are %h, expected %h", data, encode_check, reference_check(data)));
    end
    code = {encode_check, data};

    decode(code);
    if (single_error || double_error || corrected != data || syndrome != '0) begin
      fail($sformatf("clean entry %h flagged", data));
    end

    for (int first = 0; first < CODE_W; first++) begin
      decode(code ^ (CODE_W'(1) << first));
      if (!single_error || double_error || corrected != data || syndrome != code_column(
              first
          )) begin
        fail($sformatf(
             "entry %h bit %0d: single %b double %b corrected %h syndrome %h",
             data,
             first,
             single_error,
             double_error,
             corrected,
             syndrome
             ));
      end
      for (int second = first + 1; second < CODE_W; second++) begin
        decode(code ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second));
        if (single_error || !double_error) begin
          fail($sformatf(
               "entry %h bits %0d and %0d: single %b double %b",
               data,
               first,
               second,
               single_error,
               double_error
               ));
        end
      end
    end

    decode({encode_check ^ TAG_POISON_FLIP, data});
    if (single_error || !double_error || syndrome != TAG_POISON_FLIP || corrected != data) begin
      fail($sformatf(
           "poisoned entry %h: single %b double %b syndrome %h",
           data,
           single_error,
           double_error,
           syndrome
           ));
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    decodes = 0;
    #1;
    check_matrix();
    check_word('0);
    check_word('1);
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      check_word(TAG_ENTRY_W'(1) << bit_index);
      check_word(~(TAG_ENTRY_W'(1) << bit_index));
    end
    for (int count = 0; count < RANDOM_WORDS; count++) begin
      check_word(TAG_ENTRY_W'({$urandom, $urandom}));
    end
    $display("tag %0d bits: %0d entries, %0d decodes, %0d errors", TAG_ENTRY_W,
             2 + 2 * TAG_ENTRY_W + RANDOM_WORDS, decodes, errors);
    done = 1'b1;
  end

endmodule
