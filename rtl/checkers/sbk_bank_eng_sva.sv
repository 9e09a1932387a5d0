module sbk_bank_eng_sva (
    input logic clk,
    input logic rst_n,
    input logic decided_q,
    input logic lock_q,
    input logic move_q,
    input logic written_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the registered preload outcome lives only between the first and the last cycle of a preload
  outcome_clear :
  assert property (!decided_q |-> !lock_q && !move_q && !written_q)
  else $error("sbk_bank_eng: preload outcome held while no preload is decided");

  // a write-back is only made for a relocation
  written_moves :
  assert property (written_q |-> move_q)
  else $error("sbk_bank_eng: victim written back for a preload that does not relocate");

endmodule
