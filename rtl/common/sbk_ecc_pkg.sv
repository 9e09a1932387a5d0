package sbk_ecc_pkg;

  // data word code
  localparam int unsigned DATA_W = 64;
  localparam int unsigned DATA_CHECK_W = 8;

  // tag entry code
  localparam int unsigned TAG_CHECK_W = 7;
  localparam int unsigned TAG_ENTRY_W_MAX = 57;

  // Poison is stored as the good check bits with these two bits flipped. The syndrome is then this
  // even-weight value for any data, so the word always reads back as uncorrectable.
  localparam logic [DATA_CHECK_W-1:0] DATA_POISON_FLIP = 8'b0000_0011;
  localparam logic [TAG_CHECK_W-1:0] TAG_POISON_FLIP = 7'b000_0011;

  typedef logic [DATA_CHECK_W-1:0] data_column_t;
  typedef logic [TAG_CHECK_W-1:0] tag_column_t;
  typedef logic [DATA_CHECK_W-1:0][DATA_W-1:0] data_rows_t;
  typedef logic [TAG_CHECK_W-1:0][TAG_ENTRY_W_MAX-1:0] tag_rows_t;
  typedef data_column_t [DATA_W-1:0] data_columns_t;
  typedef tag_column_t [TAG_ENTRY_W_MAX-1:0] tag_columns_t;

  // Data columns are the 56 weight-3 vectors in lexicographic order of their bit positions, then the
  // 8 weight-5 vectors {k .. k+4 mod 8}. Every row then holds exactly 26 data bits.
  function automatic data_column_t data_column(int unsigned index);
    data_column_t column;
    int unsigned  count;
    column = '0;
    count  = 0;
    for (int first = 0; first < 8; first++) begin
      for (int second = first + 1; second < 8; second++) begin
        for (int third = second + 1; third < 8; third++) begin
          if (count == index) begin
            column = data_column_t'((1 << first) | (1 << second) | (1 << third));
          end
          count++;
        end
      end
    end
    for (int start = 0; start < 8; start++) begin
      if (count == index) begin
        for (int offset = 0; offset < 5; offset++) begin
          column[(start+offset)%8] = 1'b1;
        end
      end
      count++;
    end
    return column;
  endfunction

  // Four weight-3 vectors are held back so that a 31-bit entry has rows of 13 or 14 bits. They come
  // back for wider entries, followed by the weight-5 vectors and the weight-7 vector.
  function automatic logic tag_reserved(int first, int second, int third);
    return (first == 0 && second == 1 && third == 2) || (first == 0 && second == 3 && third == 4) ||
        (first == 1 && second == 3 && third == 5) || (first == 2 && second == 4 && third == 6);
  endfunction

  function automatic tag_column_t tag_column(int unsigned index);
    tag_column_t column;
    int unsigned count;
    column = '0;
    count  = 0;

    // weight 3
    for (int first = 0; first < 7; first++) begin
      for (int second = first + 1; second < 7; second++) begin
        for (int third = second + 1; third < 7; third++) begin
          if (!tag_reserved(first, second, third)) begin
            if (count == index) begin
              column = tag_column_t'((1 << first) | (1 << second) | (1 << third));
            end
            count++;
          end
        end
      end
    end

    // held-back weight 3
    for (int first = 0; first < 7; first++) begin
      for (int second = first + 1; second < 7; second++) begin
        for (int third = second + 1; third < 7; third++) begin
          if (tag_reserved(first, second, third)) begin
            if (count == index) begin
              column = tag_column_t'((1 << first) | (1 << second) | (1 << third));
            end
            count++;
          end
        end
      end
    end

    // weight 5 as the complement of weight 2
    for (int first = 0; first < 7; first++) begin
      for (int second = first + 1; second < 7; second++) begin
        if (count == index) begin
          column = ~tag_column_t'((1 << first) | (1 << second));
        end
        count++;
      end
    end

    // weight 7
    if (count == index) begin
      column = '1;
    end
    return column;
  endfunction

  function automatic data_columns_t data_columns();
    data_columns_t columns;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      columns[bit_index] = data_column(bit_index);
    end
    return columns;
  endfunction

  function automatic tag_columns_t tag_columns();
    tag_columns_t columns;
    for (int bit_index = 0; bit_index < TAG_ENTRY_W_MAX; bit_index++) begin
      columns[bit_index] = tag_column(bit_index);
    end
    return columns;
  endfunction

  function automatic data_rows_t data_rows(data_columns_t columns);
    data_rows_t rows;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      for (int row = 0; row < DATA_CHECK_W; row++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

  function automatic tag_rows_t tag_rows(tag_columns_t columns);
    tag_rows_t rows;
    for (int bit_index = 0; bit_index < TAG_ENTRY_W_MAX; bit_index++) begin
      for (int row = 0; row < TAG_CHECK_W; row++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

  // check matrix by column (syndrome of each data bit) and by row (data bits of each check bit)
  localparam data_columns_t DATA_COLUMNS = data_columns();
  localparam tag_columns_t TAG_COLUMNS = tag_columns();
  localparam data_rows_t DATA_ROWS = data_rows(DATA_COLUMNS);
  localparam tag_rows_t TAG_ROWS = tag_rows(TAG_COLUMNS);

endpackage
