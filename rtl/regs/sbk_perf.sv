module sbk_perf
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    input sbk_perf_evt_t [NUM_BANKS-1:0] perf,
    input logic                          clear,

    output logic [MAX_PARTS-1:0][APB_DATA_W-1:0] occupancy,
    output logic [MAX_PARTS-1:0][APB_DATA_W-1:0] hits,
    output logic [MAX_PARTS-1:0][APB_DATA_W-1:0] misses,
    output logic [MAX_PARTS-1:0][APB_DATA_W-1:0] writebacks
);

  localparam int unsigned COUNT_W = APB_DATA_W;
  localparam int unsigned LINES = NUM_BANKS * SETS_PER_BANK * NUM_WAYS;
  localparam int unsigned OCC_W = $clog2(LINES + 1);
  localparam int unsigned BANK_SUM_W = $clog2(NUM_BANKS + 1);
  localparam int unsigned WAY_SUM_W = $clog2(MAX_WAYS + 1);
  localparam int unsigned DEC_SUM_W = $clog2(NUM_BANKS * MAX_WAYS + 1);
  // the change of occupancy in a cycle, from -(NUM_BANKS * MAX_WAYS) up to NUM_BANKS
  localparam int unsigned DELTA_W = $clog2(NUM_BANKS * MAX_WAYS) + 1;

  // balanced adder tree over the ways of one bank
  function automatic logic [WAY_SUM_W-1:0] count_ways(input logic [MAX_WAYS-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int i = 0; i < 8; i++) pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    for (int i = 0; i < 4; i++) quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    for (int i = 0; i < 2; i++) octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    return WAY_SUM_W'(octets[0]) + WAY_SUM_W'(octets[1]);
  endfunction

  // The upper half plus one is kept in a register of its own and picked by the carry of the
  // lower sum, because synthesis merges an incrementer formed in the same cycle back into one
  // carry chain over all 32 bits. The register lags the count by a cycle after a carry or a clear,
  // and no carry can follow in that cycle, since the lower half then holds at most NUM_BANKS.
  localparam int unsigned LOW_W = COUNT_W / 2;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;

  function automatic logic [COUNT_W-1:0] count_add(input logic [COUNT_W-1:0] count,
                                                   input logic [HIGH_W-1:0] high_next,
                                                   input logic [BANK_SUM_W-1:0] events);
    logic [LOW_W:0] low_sum;
    low_sum = {1'b0, count[LOW_W-1:0]} + (LOW_W + 1)'(events);
    return {low_sum[LOW_W] ? high_next : count[COUNT_W-1:LOW_W], low_sum[LOW_W-1:0]};
  endfunction

  // ways above the build never hold a line
  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((17'(1) << NUM_WAYS) - 17'(1));

  for (genvar part = 0; part < MAX_PARTS; part++) begin : g_part
    if (part < NUM_PARTITIONS) begin : g_built
      // stage 1: events of every bank for this partition
      logic        [ NUM_BANKS-1:0]                hit_bit;
      logic        [ NUM_BANKS-1:0]                miss_bit;
      logic        [ NUM_BANKS-1:0]                writeback_bit;
      logic        [ NUM_BANKS-1:0]                inc_bit;
      logic        [ NUM_BANKS-1:0][WAY_SUM_W-1:0] dec_bank;
      logic        [BANK_SUM_W-1:0]                hit_sum;
      logic        [BANK_SUM_W-1:0]                miss_sum;
      logic        [BANK_SUM_W-1:0]                writeback_sum;
      logic        [BANK_SUM_W-1:0]                inc_sum;
      logic        [ DEC_SUM_W-1:0]                dec_sum;

      logic        [BANK_SUM_W-1:0]                hit_sum_q;
      logic        [BANK_SUM_W-1:0]                miss_sum_q;
      logic        [BANK_SUM_W-1:0]                writeback_sum_q;
      logic signed [   DELTA_W-1:0]                delta_q;

      // stage 2: counters
      logic        [     OCC_W-1:0]                occ_q;
      logic signed [       OCC_W:0]                occ_next;
      logic        [   COUNT_W-1:0]                hit_q;
      logic        [   COUNT_W-1:0]                miss_q;
      logic        [   COUNT_W-1:0]                writeback_q;
      logic        [    HIGH_W-1:0]                hit_high_next_q;
      logic        [    HIGH_W-1:0]                miss_high_next_q;
      logic        [    HIGH_W-1:0]                writeback_high_next_q;

      for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
        logic [MAX_WAYS-1:0] dec_way;

        assign hit_bit[b] = perf[b].hit && perf[b].req_part == PART_W'(part);
        assign miss_bit[b] = perf[b].miss && perf[b].req_part == PART_W'(part);
        assign writeback_bit[b] = perf[b].writeback && perf[b].writeback_part == PART_W'(part);
        assign inc_bit[b] = perf[b].occ_inc && perf[b].occ_inc_part == PART_W'(part);

        for (genvar way = 0; way < MAX_WAYS; way++) begin : g_way
          assign dec_way[way] = perf[b].occ_dec[way] && WAY_MASK[way] &&
              perf[b].occ_dec_part[way] == PART_W'(part);
        end

        assign dec_bank[b] = count_ways(dec_way);
      end

      always_comb begin
        hit_sum       = '0;
        miss_sum      = '0;
        writeback_sum = '0;
        inc_sum       = '0;
        dec_sum       = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          hit_sum       = hit_sum + BANK_SUM_W'(hit_bit[b]);
          miss_sum      = miss_sum + BANK_SUM_W'(miss_bit[b]);
          writeback_sum = writeback_sum + BANK_SUM_W'(writeback_bit[b]);
          inc_sum       = inc_sum + BANK_SUM_W'(inc_bit[b]);
          dec_sum       = dec_sum + DEC_SUM_W'(dec_bank[b]);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          hit_sum_q       <= '0;
          miss_sum_q      <= '0;
          writeback_sum_q <= '0;
          delta_q         <= '0;
        end else begin
          hit_sum_q       <= hit_sum;
          miss_sum_q      <= miss_sum;
          writeback_sum_q <= writeback_sum;
          delta_q         <= DELTA_W'(inc_sum) - DELTA_W'(dec_sum);
        end
      end

      // An uncorrectable tag entry can report an owner that held no line, so occupancy stops at 0.
      assign occ_next = $signed({1'b0, occ_q}) + (OCC_W + 1)'(delta_q);

      // A clear drops the sums in stage 1, which hold the events of the cycles before it, and
      // keeps the events of its own cycle, which enter stage 1 as it acts.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          occ_q       <= '0;
          hit_q       <= '0;
          miss_q      <= '0;
          writeback_q <= '0;
        end else begin
          occ_q <= occ_next[OCC_W] ? '0 : occ_next[OCC_W-1:0];
          if (clear) begin
            hit_q       <= '0;
            miss_q      <= '0;
            writeback_q <= '0;
          end else begin
            hit_q       <= count_add(hit_q, hit_high_next_q, hit_sum_q);
            miss_q      <= count_add(miss_q, miss_high_next_q, miss_sum_q);
            writeback_q <= count_add(writeback_q, writeback_high_next_q, writeback_sum_q);
          end
        end
      end

      always_ff @(posedge clk) begin
        hit_high_next_q       <= hit_q[COUNT_W-1:LOW_W] + HIGH_W'(1);
        miss_high_next_q      <= miss_q[COUNT_W-1:LOW_W] + HIGH_W'(1);
        writeback_high_next_q <= writeback_q[COUNT_W-1:LOW_W] + HIGH_W'(1);
      end

      assign occupancy[part]  = COUNT_W'(occ_q);
      assign hits[part]       = hit_q;
      assign misses[part]     = miss_q;
      assign writebacks[part] = writeback_q;
    end else begin : g_absent
      assign occupancy[part]  = '0;
      assign hits[part]       = '0;
      assign misses[part]     = '0;
      assign writebacks[part] = '0;
    end
  end

  // the request line is for the monitors
  logic unused_perf;

  always_comb begin
    unused_perf = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) unused_perf ^= ^perf[b].req_line;
  end

endmodule
