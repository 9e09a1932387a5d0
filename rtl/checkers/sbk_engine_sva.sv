module sbk_engine_sva
  import sbk_pkg::*;
#(
    // request lanes: the banks of one engine, or the engines of one bank's queue
    parameter int unsigned LANES = 4,
    parameter bit LANE_IS_ENGINE = 1'b0,
    parameter logic [PORT_W-1:0] ENGINE = ENG_LOCK,
    parameter bit ONE_PUSH = 1'b0,
    parameter bit HOLD = 1'b1,
    parameter bit HAS_DONE = 1'b1,
    parameter bit DONE_WHILE_BUSY = 1'b0,
    parameter int unsigned COUNT_W = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic         [LANES-1:0] valid,
    input logic         [LANES-1:0] push,
    input sbk_req_t     [LANES-1:0] req,
    input logic                     withdraw,
    input sbk_eng_rsp_t [LANES-1:0] rsp,
    input logic                     busy,
    input logic                     done,
    input logic                     done_event
);

  logic [LANES-1:0]              result;
  logic [LANES-1:0][COUNT_W-1:0] outstanding;
  logic                          drained;
  logic                          unused_by_build;

  // some builds of the checker leave these unread
  assign unused_by_build = ^{withdraw, done, done_event};

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam logic [PORT_W-1:0] OWNER = LANE_IS_ENGINE ? PORT_W'(l) : ENGINE;

    assign result[l] = rsp[l].valid && !rsp[l].pending && rsp[l].engine == OWNER;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[l] <= '0;
      end else begin
        outstanding[l] <= outstanding[l] + COUNT_W'(push[l]) - COUNT_W'(result[l]);
      end
    end

    push_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) push[l] |-> valid[l])
    else $error("push of lane %0d without valid", l);

    push_carries_owner :
    assert property (@(posedge clk) disable iff (!rst_n) push[l] |-> req[l].port == OWNER)
    else $error("lane %0d pushed a request of engine %0d", l, req[l].port);

    result_has_request :
    assert property (@(posedge clk) disable iff (!rst_n) result[l] |-> outstanding[l] != '0)
    else $error("final result of lane %0d with no request outstanding", l);

    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[l] != '1)
    else $error("lane %0d has too many requests outstanding", l);

    if (HOLD) begin : g_hold
      sbk_req_t offered_q;

      always_ff @(posedge clk) begin
        offered_q <= req[l];
      end

      offer_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid[l] && !push[l] && !withdraw |=> withdraw || (valid[l] && req[l] == offered_q))
      else $error("lane %0d withdrew or changed a request before it was taken", l);
    end
  end

  assign drained = outstanding == '0;

  if (ONE_PUSH) begin : g_one_push
    one_push :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push))
    else $error("more than one push into the queue in one cycle");
  end

  push_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) push != '0 |-> busy)
  else $error("request pushed while not busy");

  idle_is_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> drained)
  else $error("not busy with requests outstanding");

  if (HAS_DONE) begin : g_done
    event_sets_done :
    assert property (@(posedge clk) disable iff (!rst_n) done_event |-> done)
    else $error("done event without done");

    done_rises_on_event :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> done_event)
    else $error("done rose without its event");

    // a reset of one cycle clears busy without a completion, and rst_n is high again by the
    // next sample, so the cycle after a reset is left out
    busy_falls_on_completion :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(busy) |-> done_event)
    else $error("busy fell without a completion");

    if (!DONE_WHILE_BUSY) begin : g_exclusive
      done_not_busy :
      assert property (@(posedge clk) disable iff (!rst_n) busy |-> !done)
      else $error("done and busy both set");
    end
  end

endmodule
