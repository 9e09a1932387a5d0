module sbk_alloc_rank
  import sbk_pkg::*;
  import sbk_alloc_pkg::*;
(
    input logic clk,

    input sbk_alloc_best_t [UMON_SLOTS-1:0] candidates,

    // valid RANK_CYCLES cycles after the candidates settle
    output sbk_alloc_best_t winner
);

  // node n of the tree holds the winner of slots n*2^k to (n+1)*2^k-1 at level k
  sbk_alloc_best_t [RANK_LEVELS:0][UMON_SLOTS-1:0] level;

  assign level[0] = candidates;

  for (genvar depth = 0; depth < RANK_LEVELS; depth++) begin : g_level
    localparam int unsigned NODES = UMON_SLOTS >> (depth + 1);

    for (genvar node = 0; node < NODES; node++) begin : g_node
      sbk_alloc_rank_node u_node (
          .clk   (clk),
          .lower (level[depth][2*node]),
          .upper (level[depth][2*node+1]),
          .winner(level[depth+1][node])
      );
    end

    for (genvar node = NODES; node < UMON_SLOTS; node++) begin : g_unused
      assign level[depth+1][node] = '0;
    end
  end

  assign winner = level[RANK_LEVELS][0];

endmodule
