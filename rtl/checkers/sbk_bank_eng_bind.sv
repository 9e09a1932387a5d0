bind sbk_bank_eng sbk_bank_eng_sva u_bank_eng_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .decided_q(decided_q),
    .lock_q   (lock_q),
    .move_q   (move_q),
    .written_q(written_q)
);
