module sbk_xmon_sva #(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned ENTRIES   = 16,
    parameter int unsigned ENTRY_W   = 42,
    parameter int unsigned PAIR_W    = 7
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [  ENTRIES-1:0][ENTRY_W-1:0] entry,
    input logic [NUM_BANKS-1:0]              check,
    input logic [NUM_BANKS-1:0]              hit,
    input logic [NUM_BANKS-1:0]              hit_q
);

  // an entry is {valid, port, id, line}
  logic [ENTRIES-1:0]             valid;
  logic [ENTRIES-1:0][PAIR_W-1:0] pair;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_split
    assign valid[index] = entry[index][ENTRY_W-1];
    assign pair[index]  = entry[index][ENTRY_W-2-:PAIR_W];
  end

  // a port and ID hold at most one reservation
  for (genvar first = 0; first < ENTRIES; first++) begin : g_first
    for (genvar second = first + 1; second < ENTRIES; second++) begin : g_second
      one_per_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(valid[first] && valid[second] && pair[first] == pair[second]))
      else $error("two reservations for one port and ID");
    end
  end

  // the answer looked up one cycle ahead is the lookup of the check at D in the entries as they stand
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    answer_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) check[bank] |-> hit_q[bank] == hit[bank])
    else $error("bank %0d: answer looked up one cycle ahead differs from the check", bank);
  end

endmodule
