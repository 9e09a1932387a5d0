module tb_secded64;
  import sbk_ecc_pkg::*;

  localparam int unsigned CODE_W = DATA_W + DATA_CHECK_W;
  localparam int unsigned RANDOM_WORDS = 200;
  localparam int unsigned WATCHDOG_TIME = 10_000_000;

  logic        [      DATA_W-1:0] encode_data;
  logic        [DATA_CHECK_W-1:0] encode_check;
  logic        [      DATA_W-1:0] decode_data;
  logic        [DATA_CHECK_W-1:0] decode_check;
  logic        [      DATA_W-1:0] corrected;
  logic        [DATA_CHECK_W-1:0] syndrome;
  logic                           single_error;
  logic                           double_error;

  int unsigned                    errors = 0;
  int unsigned                    decodes = 0;

  sbk_secded64_enc u_enc (
      .data (encode_data),
      .check(encode_check)
  );

  sbk_secded64_dec u_dec (
      .data          (decode_data),
      .check         (decode_check),
      .data_corrected(corrected),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error)
  );

  // reference columns, built here from the construction rule
  logic [DATA_CHECK_W-1:0] reference_column[CODE_W];

  initial begin
    int index;
    index = 0;
    for (int first = 0; first < 8; first++) begin
      for (int second = first + 1; second < 8; second++) begin
        for (int third = second + 1; third < 8; third++) begin
          reference_column[index] = 8'((1 << first) | (1 << second) | (1 << third));
          index++;
        end
      end
    end
    for (int start = 0; start < 8; start++) begin
      reference_column[index] = 8'({2{8'b0001_1111}} >> (8 - start));
      index++;
    end
    for (int row = 0; row < 8; row++) begin
      reference_column[DATA_W+row] = 8'(1 << row);
    end
  end

  function automatic logic [DATA_CHECK_W-1:0] reference_check(logic [DATA_W-1:0] data);
    logic [DATA_CHECK_W-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (data[bit_index]) begin
        check ^= reference_column[bit_index];
      end
    end
    return check;
  endfunction

  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int unsigned ERROR_LIMIT = 10;

  task automatic fail(string message);
    errors++;
    $display("ERROR: %s", message);
    if (errors >= ERROR_LIMIT) $fatal(1, "FAIL tb_secded64: stopped at %0d errors", errors);
  endtask

  task automatic decode(logic [CODE_W-1:0] code);
    {decode_check, decode_data} = code;
    #1;
    decodes++;
  endtask

  // matrix shape seen through the encoder
  task automatic check_matrix();
    logic [DATA_CHECK_W-1:0] column[DATA_W];
    int row_weight[DATA_CHECK_W];
    for (int row = 0; row < DATA_CHECK_W; row++) begin
      row_weight[row] = 0;
    end
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      encode_data = DATA_W'(1) << bit_index;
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
      for (int row = 0; row < DATA_CHECK_W; row++) begin
        row_weight[row] += int'(encode_check[row]);
      end
    end
    for (int row = 0; row < DATA_CHECK_W; row++) begin
      if (row_weight[row] != 26) begin
        fail($sformatf("row %0d covers %0d data bits, expected 26", row, row_weight[row]));
      end
    end
  endtask

  // every single and double error of one word
  task automatic check_word(logic [DATA_W-1:0] data);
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
      fail($sformatf("clean word %h flagged", data));
    end

    for (int first = 0; first < CODE_W; first++) begin
      decode(code ^ (CODE_W'(1) << first));
      if (!single_error || double_error || corrected != data ||
          syndrome != reference_column[first]) begin
        fail($sformatf(
             "word %h bit %0d: single %b double %b corrected %h syndrome %h",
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
               "word %h bits %0d and %0d: single %b double %b",
               data,
               first,
               second,
               single_error,
               double_error
               ));
        end
      end
    end

    decode({encode_check ^ DATA_POISON_FLIP, data});
    if (single_error || !double_error || syndrome != DATA_POISON_FLIP || corrected != data) begin
      fail($sformatf(
           "poisoned word %h: single %b double %b syndrome %h",
           data,
           single_error,
           double_error,
           syndrome
           ));
    end
  endtask

  initial begin
    int unsigned words;
    #1;
    check_matrix();

    words = 0;
    check_word('0);
    check_word('1);
    words += 2;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      check_word(DATA_W'(1) << bit_index);
      check_word(~(DATA_W'(1) << bit_index));
      words += 2;
    end
    for (int count = 0; count < RANDOM_WORDS; count++) begin
      check_word({$urandom, $urandom});
      words++;
    end

    if (errors == 0) begin
      $display("PASS tb_secded64: %0d words, %0d decodes", words, decodes);
    end else begin
      $fatal(1, "FAIL tb_secded64: %0d errors", errors);
    end
    $finish;
  end

  // watchdog, far behind the last decode
  initial begin
    #(WATCHDOG_TIME);
    $fatal(1, "FAIL tb_secded64: watchdog");
  end

endmodule
