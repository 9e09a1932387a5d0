module sbk_bank_data_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned SETS_PER_BANK = 256
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           data_valid,
    input data_op_e                       data_op,
    input logic      [         SET_W-1:0] data_set,
    input logic      [         WAY_W-1:0] data_way,
    input logic      [    LINE_BYTES-1:0] data_wstrb,
    input logic      [WORDS_PER_LINE-1:0] data_poison,
    input logic                           data_victim,
    input logic                           read_valid,
    input logic      [         SET_W-1:0] read_set,
    input logic      [         WAY_W-1:0] read_way,
    input logic                           book_now,
    input logic                           book_next,
    input logic                           hold_m,
    input logic      [         SET_W-1:0] hold_m_set,
    input logic                           hold_e,
    input logic      [         SET_W-1:0] hold_e_set
);

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned WAY_BITS = $clog2(NUM_WAYS);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic uses_read;
  logic read_access;
  logic held;

  assign uses_read = data_valid && (data_op inside {DOP_READ, DOP_RMW, DOP_CORRECT, DOP_CLEAN,
                                                    DOP_SCRUB} || (data_op == DOP_FILL && data_victim));
  assign read_access = uses_read || (data_valid && data_op == DOP_MOVE);
  assign held = (hold_m && hold_m_set[SET_BITS-1:0] == data_set[SET_BITS-1:0])
      || (hold_e && hold_e_set[SET_BITS-1:0] == data_set[SET_BITS-1:0]);

  // the line used at E is the one read at D
  read_issued :
  assert property (read_access |-> read_valid && !book_now)
  else $error("sbk_bank_data: operation %0d uses a read that was not issued", data_op);

  read_of_own_row :
  assert property (uses_read |-> read_set[SET_BITS-1:0] == data_set[SET_BITS-1:0]
                   && read_way[WAY_BITS-1:0] == data_way[WAY_BITS-1:0])
  else $error("sbk_bank_data: operation %0d reads way %0d and uses way %0d", data_op, read_way,
              data_way);

  // a rewrite keeps its set to itself until the write is issued
  held_set_untouched :
  assert property (data_valid |-> !held)
  else $error("sbk_bank_data: operation %0d on set %0h, which a rewrite holds", data_op, data_set);

  write_at_m_free :
  assert property (data_valid && data_op inside {DOP_FILL, DOP_WRITE} |-> !book_next)
  else $error("sbk_bank_data: write at M collides with a rewrite");

  write_whole_words :
  assert property (data_valid && data_op == DOP_WRITE
                   |-> (touched_words(data_wstrb) & ~full_words(data_wstrb)) == '0
                   && data_poison == '0)
  else $error("sbk_bank_data: full-word write with a partial word or poison");

endmodule
