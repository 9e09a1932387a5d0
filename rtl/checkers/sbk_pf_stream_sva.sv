module sbk_pf_stream_sva
  import sbk_pkg::*;
  import sbk_pf_pkg::*;
#(
    parameter  int unsigned PF_STREAMS = 8,
    localparam int unsigned RANK_W     = $clog2(PF_STREAMS)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        train_valid,
    input logic          [  PF_PAGE_W-1:0]             page,
    input sbk_pf_entry_t [ PF_STREAMS-1:0]             entry,
    input logic          [ PF_STREAMS-1:0]             match,
    input logic          [ PF_STREAMS-1:0]             trained,
    input logic          [ PF_STREAMS-1:0][RANK_W-1:0] rank,
    input logic                                        room,
    input logic                                        fire,
    input logic                                        send,
    input logic          [LINE_ADDR_W-1:0]             send_line,
    input logic          [  PF_PAGE_W-1:0]             owed_page,
    input logic                                        owed_valid,
    input logic          [PF_DEGREE_W-1:0]             owed_left
);

  logic [PF_STREAMS-1:0] ranks_seen;

  always_comb begin
    ranks_seen = '0;
    for (int e = 0; e < PF_STREAMS; e++) begin
      if (32'(rank[e]) < PF_STREAMS) ranks_seen[rank[e]] = 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // candidate buffer handshake, one line per cycle
  no_send_when_full :
  assert property (send |-> room)
  else $error("sbk_pf_stream: line sent into a full candidate buffer");

  // pages
  trigger_in_page :
  assert property (send && fire |-> send_line[LINE_ADDR_W-1:PF_INDEX_W] == page)
  else $error("sbk_pf_stream: trigger sent line %h outside page %h", send_line, page);

  owed_in_page :
  assert property (send && !fire |-> send_line[LINE_ADDR_W-1:PF_INDEX_W] == owed_page)
  else $error("sbk_pf_stream: owed line %h outside page %h", send_line, owed_page);

  // table
  one_match :
  assert property ($onehot0(match))
  else $error("sbk_pf_stream: more than one entry holds the page and partition");

  one_trained :
  assert property (train_valid ? $onehot(trained) : trained == '0)
  else $error("sbk_pf_stream: training did not choose exactly one entry");

  ranks_distinct :
  assert property (&ranks_seen)
  else $error("sbk_pf_stream: recency ranks are not a permutation");

  owed_count :
  assert property (owed_valid |-> owed_left != '0 && owed_left <= PF_DEGREE_W'(4))
  else $error("sbk_pf_stream: owed list with %0d lines left", owed_left);

  for (genvar e = 0; e < PF_STREAMS; e++) begin : g_entry
    confidence_needs_stride :
    assert property (entry[e].valid && entry[e].conf != '0 |-> entry[e].stride != '0)
    else $error("sbk_pf_stream: entry %0d has confidence without a stride", e);

    stride_in_range :
    assert property (entry[e].valid |-> entry[e].stride != PF_STRIDE_W'(1 << (PF_STRIDE_W - 1)))
    else $error("sbk_pf_stream: entry %0d stride out of range", e);
  end

  trigger_sent :
  cover property (send && fire);

  owed_sent :
  cover property (send && !fire);

endmodule
