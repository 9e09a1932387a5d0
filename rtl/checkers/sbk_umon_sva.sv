module sbk_umon_sva
  import sbk_pkg::*;
  import sbk_umon_pkg::*;
#(
    parameter int unsigned ROWS    = 64,
    parameter int unsigned ROW_W   = 6,
    parameter int unsigned LATENCY = 5,
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned BANK_BITS = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_done,
    input logic                            perf_counted,
    input logic         [ LINE_ADDR_W-1:0] event_line,
    input logic                            taken,
    input logic                            read_enable,
    input logic         [       ROW_W-1:0] read_row,
    input logic                            write_enable,
    input logic                            write_valid,
    input logic         [       ROW_W-1:0] write_row,
    input sbk_atd_row_t                    write_data,
    input logic                            compare_valid,
    input logic         [       ROW_W-1:0] compare_row,
    input sbk_atd_row_t                    compare_base,
    input logic                            update_valid,
    input logic         [       ROW_W-1:0] update_row,
    input sbk_atd_row_t                    update_base,
    input logic                            evt_valid,
    input logic         [UMON_INDEX_W-1:0] evt_index
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic         [ATD_ENTRIES-1:0] written_ranks;
  sbk_atd_row_t                   shadow             [ROWS];
  logic         [       ROWS-1:0] shadow_known;
  int unsigned                    cycles_since_reset;
  sbk_atd_row_t                   compare_expected;
  sbk_atd_row_t                   update_expected;

  always_comb begin
    written_ranks = '0;
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      written_ranks[write_data.rank[entry]] = 1'b1;
    end
  end

  // every row as written, to check what the forwarding hands to compare and update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known       <= '0;
      cycles_since_reset <= 0;
    end else begin
      if (cycles_since_reset <= LATENCY) cycles_since_reset <= cycles_since_reset + 1;
      if (write_enable) begin
        shadow[write_row]       <= write_data;
        shadow_known[write_row] <= 1'b1;
      end
    end
  end

  // The write register holds the row written in this cycle, so the shadow does not have it yet.
  assign compare_expected = (write_valid && write_row == compare_row) ? write_data :
      shadow[compare_row];
  assign update_expected  = (write_valid && write_row == update_row) ? write_data :
      shadow[update_row];

  no_event_in_sweep :
  assert property (!init_done |-> !perf_counted)
  else $error("sbk_umon_atd: counted event before init_done is dropped");

  event_of_own_bank :
  assert property (perf_counted |-> line_bank(event_line, BANK_BITS) == BANK_W'(BANK_INDEX))
  else $error("sbk_umon_atd: event of another bank reached the slice of bank %0d", BANK_INDEX);

  init_done_stays :
  assert property (init_done |=> init_done)
  else $error("sbk_umon_atd: init_done fell without reset");

  one_outcome_per_event :
  assert property (cycles_since_reset > LATENCY |-> evt_valid == $past(taken, LATENCY))
  else $error("sbk_umon_atd: evt does not follow the taken event by %0d cycles", LATENCY);

  outcome_index_in_range :
  assert property (evt_valid |-> 32'(evt_index) <= UMON_MISS_INDEX)
  else $error("sbk_umon_atd: evt index %0d", evt_index);

  outcome_is_write :
  assert property (evt_valid |-> write_enable && write_valid)
  else $error("sbk_umon_atd: evt without its row write");

  ranks_are_permutation :
  assert property (write_enable |-> written_ranks == '1)
  else $error("sbk_umon_atd: row %0d written with ranks that are not a permutation", write_row);

  no_read_on_written_row :
  assert property (!(read_enable && write_enable && read_row == write_row))
  else $error("sbk_umon_atd: read and write of row %0d in one cycle", read_row);

  no_read_in_sweep :
  assert property (!init_done |-> !read_enable)
  else $error("sbk_umon_atd: read during the reset sweep");

  compare_row_swept :
  assert property (compare_valid |-> shadow_known[compare_row])
  else $error("sbk_umon_atd: row %0d used before the sweep wrote it", compare_row);

  compare_sees_newest_row :
  assert property (compare_valid |-> compare_base == compare_expected)
  else $error("sbk_umon_atd: compare took a stale copy of row %0d", compare_row);

  update_sees_newest_row :
  assert property (update_valid |-> update_base == update_expected)
  else $error("sbk_umon_atd: update took a stale copy of row %0d", update_row);

endmodule
