module sbk_perf_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned NUM_PARTITIONS = 16,
    parameter int unsigned NUM_EVT_SOURCES = NUM_BANKS + 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input sbk_perf_evt_t [NUM_BANKS-1:0]       perf,
    input logic                                clear,
    input logic          [MAX_PARTS-1:0][31:0] occupancy,
    input logic          [MAX_PARTS-1:0][31:0] hits,
    input sbk_err_evt_t  [NUM_EVT_SOURCES-1:0] err_event
);

  localparam int unsigned LINES = NUM_BANKS * SETS_PER_BANK * NUM_WAYS;
  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((17'(1) << NUM_WAYS) - 17'(1));

  function automatic logic built(input logic [PART_W-1:0] part);
    return {1'b0, part} < (PART_W + 1)'(NUM_PARTITIONS);
  endfunction

  logic [APB_DATA_W+PART_W-1:0] occupancy_sum;
  logic                         counts_unknown;

  always_comb begin
    occupancy_sum = '0;
    for (int part = 0; part < MAX_PARTS; part++) begin
      occupancy_sum = occupancy_sum + (APB_DATA_W + PART_W)'(occupancy[part]);
    end
  end

  assign counts_unknown = $isunknown({occupancy, hits});

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) !(perf[b].hit && perf[b].miss));

    a_request_part_built :
    assert property (@(posedge clk) disable iff (!rst_n) perf[b].hit || perf[b].miss |-> built(
        perf[b].req_part
    ));

    a_owner_part_built :
    assert property (@(posedge clk) disable iff (!rst_n) perf[b].occ_inc |-> built(
        perf[b].occ_inc_part
    ));

    a_writeback_part_built :
    assert property (@(posedge clk) disable iff (!rst_n) perf[b].writeback |-> built(
        perf[b].writeback_part
    ));

    a_way_built :
    assert property (@(posedge clk) disable iff (!rst_n) (perf[b].occ_dec & ~WAY_MASK) == '0);

    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      a_old_owner_built :
      assert property (@(posedge clk) disable iff (!rst_n) perf[b].occ_dec[way] |-> built(
          perf[b].occ_dec_part[way]
      ));
    end
  end

  // An uncorrectable tag row is dropped by its stored valid bits and owners, which the
  // specification lets OCC follow, so each such event may leave up to a row of ways miscounted.
  localparam int unsigned SLACK_W = APB_DATA_W + PART_W;

  logic [SLACK_W-1:0] tag_slack_q;
  logic [SLACK_W-1:0] tag_events;

  always_comb begin
    tag_events = '0;
    for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
      if (err_event[source].valid && err_event[source].etype == ERR_TAG_UNCORR) begin
        tag_events = tag_events + SLACK_W'(NUM_WAYS);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_slack_q <= '0;
    end else if (tag_slack_q < SLACK_W'(LINES)) begin
      tag_slack_q <= tag_slack_q + tag_events;
    end
  end

  // a partition count that went below zero wraps far above the capacity
  a_occupancy_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_sum <= SLACK_W'(LINES) + tag_slack_q);

  a_counts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !counts_unknown);

  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) clear);
  c_every_bank_removes :
  cover property (@(posedge clk) disable iff (!rst_n) perf[NUM_BANKS-1].occ_dec == WAY_MASK);

endmodule

bind sbk_regs sbk_perf_sva #(
    .NUM_BANKS      (NUM_BANKS),
    .SETS_PER_BANK  (SETS_PER_BANK),
    .NUM_WAYS       (NUM_WAYS),
    .NUM_PARTITIONS (NUM_PARTITIONS),
    .NUM_EVT_SOURCES(NUM_EVT_SOURCES)
) u_perf_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .perf     (perf_event),
    .clear    (count_clear),
    .occupancy(occupancy),
    .hits     (hits),
    .err_event(err_event)
);
