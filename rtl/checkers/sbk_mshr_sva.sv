module sbk_mshr_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    input mshr_state_e [MSHRS_PER_BANK-1:0]                  state,
    input logic        [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] lines,
    input logic        [MSHRS_PER_BANK-1:0]                  visible,
    input logic        [MSHRS_PER_BANK-1:0]                  has_read,
    input logic        [MSHRS_PER_BANK-1:0]                  full,
    input logic        [MSHRS_PER_BANK-1:0]                  in_flight_q,
    input logic        [MSHRS_PER_BANK-1:0]                  free_next,
    input logic                                              free_any,
    input logic        [        MSHR_W-1:0]                  free_idx,
    input logic        [MSHRS_PER_BANK-1:0][     PART_W-1:0] part,
    input logic        [     MAX_PARTS-1:0][       MSHR_W:0] held,
    input logic        [     MAX_PARTS-1:0]                  part_full,
    input logic        [MSHRS_PER_BANK-1:0]                  preload,
    input logic        [MSHRS_PER_BANK-1:0]                  failed,

    input logic              alloc,
    input logic              alloc_preload,
    input logic [MSHR_W-1:0] alloc_idx,
    input logic [PART_W-1:0] alloc_part,
    input logic              merge,
    input logic [MSHR_W-1:0] merge_idx,
    input logic              target_is_write,
    input resp_e             target_resp,
    input logic              pass,
    input logic [MSHR_W-1:0] pass_idx,

    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [LINE_ADDR_W-1:0] ar_line,
    input logic [     MSHR_W-1:0] ar_mshr,
    input logic                   r_valid,
    input logic [     MSHR_W-1:0] r_mshr,
    input logic                   fwd_valid,
    input logic [     MSHR_W-1:0] fwd_mshr,
    input logic                   rsp_push,
    input logic                   rsp_space,

    // fill pass offer
    input logic              fill_reject,
    input logic              offer_q,
    input logic [MSHR_W-1:0] offer_idx_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic lines_distinct(
      input logic [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] entry_lines,
      input logic [MSHRS_PER_BANK-1:0] entry_visible);
    logic ok;
    ok = 1'b1;
    for (int first = 0; first < MSHRS_PER_BANK; first++) begin
      for (int second = first + 1; second < MSHRS_PER_BANK; second++) begin
        if (entry_visible[first] && entry_visible[second]
            && entry_lines[first] == entry_lines[second]) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic [MAX_PARTS-1:0][MSHR_W:0] count_owned(
      input mshr_state_e [MSHRS_PER_BANK-1:0] entry_state,
      input logic [MSHRS_PER_BANK-1:0][PART_W-1:0] entry_part);
    logic [MAX_PARTS-1:0][MSHR_W:0] counts;
    counts = '0;
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (entry_state[i] != MS_IDLE) begin
        counts[entry_part[i]] = counts[entry_part[i]] + 1'b1;
      end
    end
    return counts;
  endfunction

  function automatic logic lowest_free(input logic [MSHRS_PER_BANK-1:0] entries,
                                       input logic [MSHR_W-1:0] index);
    logic ok;
    ok = entries[index];
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      if (MSHR_W'(i) < index && entries[i]) ok = 1'b0;
    end
    return ok;
  endfunction

  // one entry per line
  one_entry_per_line :
  assert property (lines_distinct(lines, visible))
  else $error("sbk_mshr: two entries wait for one line");

  // allocation and merge
  held_counts_entries :
  assert property (held == count_owned(state, part))
  else $error("sbk_mshr: partition counts differ from the allocated entries");

  free_choice :
  assert property (free_any == |free_next && (!free_any || lowest_free(free_next, free_idx)))
  else $error("sbk_mshr: free entry %0d is not the lowest of %b", free_idx, free_next);

  alloc_into_free :
  assert property (alloc |-> free_next[alloc_idx])
  else $error("sbk_mshr: allocation into busy entry %0d", alloc_idx);

  alloc_within_quota :
  assert property (alloc |-> !part_full[alloc_part])
  else $error("sbk_mshr: allocation over the quota of partition %0d", alloc_part);

  merge_into_waiting :
  assert property (merge |-> visible[merge_idx] && !full[merge_idx])
  else $error("sbk_mshr: merge into entry %0d that cannot take it", merge_idx);

  write_merge_before_reads :
  assert property (merge && target_is_write |-> !has_read[merge_idx])
  else $error("sbk_mshr: write merged behind a read target");

  // entries store only whether a target is exclusive
  target_resp_stored :
  assert property ((alloc && !alloc_preload) || merge |-> target_resp inside {RESP_OKAY, RESP_EXOKAY})
  else $error("sbk_mshr: target stored with response %0d", target_resp);

  not_alloc_and_merge :
  assert property (!(alloc && merge))
  else $error("sbk_mshr: allocation and merge in one cycle");

  // preload entries
  preload_without_target :
  assert property (alloc && alloc_preload |=> !has_read[$past(
      alloc_idx
  )] && !full[$past(
      alloc_idx
  )])
  else $error("sbk_mshr: preload entry %0d allocated with a target", $past(alloc_idx));

  failed_pass_only_for_preload :
  assert property (pass && failed[pass_idx] |-> preload[pass_idx])
  else $error("sbk_mshr: fill pass for entry %0d whose fill failed", pass_idx);

  // line arrival
  ar_for_fill_request :
  assert property (ar_valid |-> state[ar_mshr] == MS_FILL_REQ)
  else $error("sbk_mshr: fill read for entry %0d not waiting to send it", ar_mshr);

  ar_held :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_line) && $stable(ar_mshr))
  else $error("sbk_mshr: fill read changed before it was taken");

  beat_for_waiting_entry :
  assert property (r_valid |-> state[r_mshr] == MS_FILL_WAIT)
  else $error("sbk_mshr: fill beat for entry %0d that sent no read", r_mshr);

  forward_for_waiting_entry :
  assert property (fwd_valid |-> state[fwd_mshr] == MS_FWD_WAIT)
  else $error("sbk_mshr: forwarded line for entry %0d that claimed none", fwd_mshr);

  // fill pass
  pass_for_complete_line :
  assert property (pass |-> state[pass_idx] == MS_PASS)
  else $error("sbk_mshr: fill pass for entry %0d without its line", pass_idx);

  logic [MSHRS_PER_BANK-1:0] pass_wait;

  always_comb begin
    for (int i = 0; i < MSHRS_PER_BANK; i++) begin
      pass_wait[i] = state[i] == MS_PASS;
    end
  end

  pass_in_flight_waits :
  assert property ((in_flight_q & ~pass_wait) == '0)
  else $error("sbk_mshr: pass in flight for an entry that is not waiting for it");

  // responses
  response_space :
  assert property (rsp_push |-> rsp_space)
  else $error("sbk_mshr: response without space");

  // coverage
  all_entries_busy :
  cover property (free_next == '0);

  quota_reached :
  cover property (|part_full[0]);
  // a refused fill pass is offered again first, so the fill source keeps its order
  fill_reoffer :
  assert property (fill_reject |=> offer_q && offer_idx_q == $past(pass_idx))
  else
    $error(
        "sbk_mshr: the refused fill pass of entry %0d is not offered again first", $past(pass_idx)
    );

endmodule
