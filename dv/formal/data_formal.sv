module data_formal
  import sbk_pkg::*;
  import sbk_ecc_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned SETS_PER_BANK = 4,
    parameter int unsigned NUM_WAYS      = 4,
    // the tracked word of the line
    parameter int unsigned WORD          = 0
) (
    input logic clk,

    // work from the bank control at D
    input logic                           data_valid,
    input data_op_e                       data_op,
    input logic      [         SET_W-1:0] data_set,
    input logic      [         WAY_W-1:0] data_way,
    input logic      [   LINE_ADDR_W-1:0] data_line,
    input logic      [        LINE_W-1:0] data_wdata,
    input logic      [    LINE_BYTES-1:0] data_wstrb,
    input logic      [WORDS_PER_LINE-1:0] data_poison,
    input logic                           data_victim,
    input logic      [          EB_W-1:0] data_eb_idx,
    input rsp_info_t                      data_rsp,
    input logic                           read_valid,
    input logic      [         WAY_W-1:0] read_way,

    // the tracked row
    input logic [$clog2(SETS_PER_BANK)-1:0] sym_set,
    input logic [     $clog2(NUM_WAYS)-1:0] sym_way
);

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned WAY_BITS = $clog2(NUM_WAYS);
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // the symbolic values hold from the first cycle
  logic [SET_BITS+WAY_BITS-1:0] sym_first;

  always_ff @(posedge clk) sym_first <= {sym_set, sym_way};

  always_comb begin
    if (started) assume ({sym_set, sym_way} == sym_first);
  end

  logic                                 book_now;
  logic                                 book_next;
  logic                                 hold_m;
  logic         [          SET_W-1:0]   hold_m_set;
  logic                                 hold_e;
  logic         [          SET_W-1:0]   hold_e_set;
  logic         [                1:0]   rsp_inflight;
  logic                                 rsp_push;
  sbk_rsp_t                             rsp_line;
  logic                                 victim_load;
  sbk_eb_data_t                         victim_line;
  logic                                 correct_push;
  logic         [          SET_W-1:0]   correct_set;
  logic         [          WAY_W-1:0]   correct_way;
  logic                                 scrub_end;
  sbk_err_evt_t                         data_err;

  // unit under proof, with the RAM wrapper and the codecs
  sbk_bank_data #(
      .BANK_INDEX   (0),
      .NUM_WAYS     (NUM_WAYS),
      .SETS_PER_BANK(SETS_PER_BANK)
  ) u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .data_valid  (data_valid),
      .data_op     (data_op),
      .data_set    (data_set),
      .data_way    (data_way),
      .data_line   (data_line),
      .data_wdata  (data_wdata),
      .data_wstrb  (data_wstrb),
      .data_poison (data_poison),
      .data_victim (data_victim),
      .data_eb_idx (data_eb_idx),
      .data_rsp    (data_rsp),
      .read_valid  (read_valid),
      .read_set    (data_set),
      .read_way    (read_way),
      .book_now    (book_now),
      .book_next   (book_next),
      .hold_m      (hold_m),
      .hold_m_set  (hold_m_set),
      .hold_e      (hold_e),
      .hold_e_set  (hold_e_set),
      .rsp_inflight(rsp_inflight),
      .rsp_push    (rsp_push),
      .rsp_line    (rsp_line),
      .victim_load (victim_load),
      .victim_line (victim_line),
      .correct_push(correct_push),
      .correct_set (correct_set),
      .correct_way (correct_way),
      .scrub_end   (scrub_end),
      .data_err    (data_err)
  );

  // what the bank control guarantees at D
  logic uses_read;
  logic held;
  logic partial;

  assign uses_read = data_op inside {DOP_READ, DOP_RMW, DOP_CORRECT, DOP_CLEAN, DOP_SCRUB}
      || (data_op == DOP_FILL && data_victim);
  assign held = (hold_m && hold_m_set[SET_BITS-1:0] == data_set[SET_BITS-1:0])
      || (hold_e && hold_e_set[SET_BITS-1:0] == data_set[SET_BITS-1:0]);
  assign partial = |(touched_words(data_wstrb) & ~full_words(data_wstrb));

  always_comb begin
    if (started && data_valid) begin
      assume (!held);
      if (uses_read || data_op == DOP_MOVE) assume (read_valid && !book_now);
      if (uses_read) assume (read_way[WAY_BITS-1:0] == data_way[WAY_BITS-1:0]);
      if (data_op inside {DOP_FILL, DOP_WRITE}) assume (!book_next);
      if (data_op == DOP_WRITE) assume (!partial && data_poison == '0);
    end
  end

  // the tracked word as the specification orders the operations at D
  logic [           WORD_W-1:0] tracked;
  logic                         tracked_known;
  logic                         tracked_poisoned;
  logic [         WAY_BITS-1:0] tracked_way;
  logic                         at_row;
  logic                         from_row;
  logic [       WORD_BYTES-1:0] word_strobes;
  logic [           WORD_W-1:0] word_data;
  logic [           WORD_W-1:0] merged;

  assign at_row = data_set[SET_BITS-1:0] == sym_set && data_way[WAY_BITS-1:0] == tracked_way;
  assign from_row = data_op == DOP_MOVE && data_set[SET_BITS-1:0] == sym_set
      && read_way[WAY_BITS-1:0] == tracked_way;
  assign word_strobes = data_wstrb[WORD*WORD_BYTES+:WORD_BYTES];
  assign word_data = data_wdata[WORD*WORD_W+:WORD_W];

  always_comb begin
    for (int index = 0; index < WORD_BYTES; index++) begin
      merged[index*8+:8] = word_strobes[index] ? word_data[index*8+:8] : tracked[index*8+:8];
    end
  end

  // A relocation out of the tracked row takes the word along to its new way. One into the row
  // from another way brings a word that is not tracked.
  always_ff @(posedge clk) begin
    if (!started) begin
      tracked_known    <= 1'b0;
      tracked_poisoned <= 1'b0;
      tracked_way      <= sym_way;
    end else if (data_valid && from_row) begin
      tracked_way <= data_way[WAY_BITS-1:0];
    end else if (data_valid && at_row) begin
      case (data_op)
        DOP_FILL: begin
          tracked          <= word_data;
          tracked_known    <= 1'b1;
          tracked_poisoned <= data_poison[WORD];
        end
        DOP_WRITE, DOP_RMW: begin
          // a write of all eight bytes makes the word good, a partial write keeps its poison
          tracked <= merged;
          if (&word_strobes) begin
            tracked_known    <= 1'b1;
            tracked_poisoned <= 1'b0;
          end
        end
        DOP_MOVE: tracked_known <= 1'b0;
        default: ;
      endcase
    end
  end

  function automatic logic [DATA_CHECK_W-1:0] check_of(input logic [WORD_W-1:0] word);
    logic [DATA_CHECK_W-1:0] check;
    for (int row = 0; row < DATA_CHECK_W; row++) begin
      check[row] = ^(word & DATA_ROWS[row]);
    end
    return check;
  endfunction

  // reads in flight, with the word the specification expects
  typedef struct packed {
    logic                  valid;
    data_op_e              op;
    logic                  victim;
    logic                  of_row;
    logic                  known;
    logic                  poisoned;
    logic [WORD_W-1:0]     word;
  } read_t;

  read_t read_d;
  read_t read_m;
  read_t read_e;

  assign read_d = '{
      valid: data_valid,
      op: data_op,
      victim: data_victim,
      of_row: data_op == DOP_MOVE ? from_row : at_row,
      known: tracked_known,
      poisoned: tracked_poisoned,
      word: tracked
  };

  always_ff @(posedge clk) begin
    if (!started) begin
      read_m.valid <= 1'b0;
      read_e.valid <= 1'b0;
    end else begin
      read_m <= read_d;
      read_e <= read_m;
    end
  end

  // Every read of the row returns the last data written, stored with its check bits from the
  // code table and the poison pattern, and the line that leaves E is the decode of that read.
  logic                      check_e;
  logic                      read_used;
  logic [BEATS_PER_LINE-1:0] sym_beat;
  logic [        WORD_W-1:0] stored_e;
  logic [  DATA_CHECK_W-1:0] stored_check_e;
  logic [        WORD_W-1:0] decoded_e;
  logic                      single_e;
  logic                      double_e;

  assign check_e        = started && read_e.valid && read_e.of_row && read_e.known;
  assign read_used      = read_e.op inside {DOP_READ, DOP_RMW, DOP_CORRECT, DOP_CLEAN, DOP_SCRUB,
      DOP_MOVE} || (read_e.op == DOP_FILL && read_e.victim);
  assign sym_beat       = BEATS_PER_LINE'(1) << (WORD * WORD_BYTES / BEAT_BYTES);
  assign stored_e       = u_data.e_code_q[WORD*CODEWORD_W+:WORD_W];
  assign stored_check_e = u_data.e_code_q[WORD*CODEWORD_W+WORD_W+:DATA_CHECK_W];
  assign decoded_e      = u_data.e_corrected[WORD];
  assign single_e       = u_data.e_single[WORD];
  assign double_e       = u_data.e_double[WORD];

  // The decoder inverts the stored form of every word, as the codec task proves. Taking that as
  // given here keeps the parity trees of the decoder out of this proof.
  always_comb begin
    if (stored_check_e == check_of(stored_e)) begin
      assume (decoded_e == stored_e && !single_e && !double_e);
    end
    if (stored_check_e == (check_of(stored_e) ^ DATA_POISON_FLIP)) begin
      assume (decoded_e == stored_e && !single_e && double_e);
    end
  end

  always_comb begin
    if (check_e && read_used) begin
      assert (stored_e == read_e.word);
      assert (stored_check_e == (check_of(stored_e) ^ (read_e.poisoned ? DATA_POISON_FLIP : '0)));
    end
    if (check_e && read_e.op == DOP_READ && rsp_push) begin
      assert (rsp_line.data[WORD*WORD_W+:WORD_W] == decoded_e);
      if (double_e) assert (|(rsp_line.beat_err & sym_beat));
    end
    if (check_e && victim_load && read_e.op inside {DOP_FILL, DOP_CLEAN}) begin
      assert (victim_line.data[WORD*WORD_W+:WORD_W] == decoded_e);
      assert (victim_line.poison[WORD] == double_e);
    end
  end

endmodule
