module sbk_eng_queue
  import sbk_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    sbk_eng_if.queue lock,
    sbk_eng_if.queue maint,
    sbk_eng_if.queue scrub,

    sbk_queue_if.source engine_q,

    sbk_bank_stat_if.observer stat
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned ENGINE_W = $clog2(NUM_ENGINES);
  localparam logic [ENGINE_W-1:0] LAST_ENGINE = ENGINE_W'(NUM_ENGINES - 1);

  sbk_req_t                   entry          [DEPTH];
  logic     [      PTR_W-1:0] tail;
  logic     [      PTR_W-1:0] issue_ptr;
  logic     [      PTR_W-1:0] commit_ptr;
  logic     [      PTR_W-1:0] count;
  logic                       space;
  logic                       pending;
  logic                       own_result;
  logic                       accept;
  logic                       reject;
  logic     [NUM_ENGINES-1:0] request;
  sbk_req_t [NUM_ENGINES-1:0] offered;
  logic     [   ENGINE_W-1:0] last_grant;
  logic     [NUM_ENGINES-1:0] after_last;
  logic     [NUM_ENGINES-1:0] pick;
  logic     [   ENGINE_W-1:0] pick_index;
  logic     [NUM_ENGINES-1:0] grant;
  logic                       push;
  sbk_req_t                   push_req;
  logic     [     PART_W-1:0] committed_part;
  logic                       blocked;
  reason_e                    block_reason;
  logic     [     MSHR_W-1:0] block_mshr;
  logic     [     PART_W-1:0] block_part;
  logic                       wake_select;
  logic                       wake_level;
  logic                       unused_stat;

  // the pointers wrap at their width
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("sbk_eng_queue: DEPTH must be a power of two, at least 2");
  end

  // results and the sweep flag are for the engines
  assign unused_stat = ^{stat.eng, stat.init_done};

  assign count = tail - commit_ptr;
  assign space = count != PTR_W'(DEPTH);
  assign pending = tail != issue_ptr;
  assign own_result = stat.dres.valid && stat.dres.src == SRC_ENGINE;
  assign accept = own_result && stat.dres.accept;
  assign reject = own_result && !stat.dres.accept;
  assign committed_part = entry[commit_ptr[INDEX_W-1:0]].part;

  // engine round-robin
  assign request = {scrub.valid, maint.valid, lock.valid};
  assign offered = {scrub.req, maint.req, lock.req};

  // the lowest requester after the last grant, else the lowest requester
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      after_last[engine] = request[engine] && engine > int'(last_grant);
    end
    if (after_last != '0) begin
      pick = after_last & (~after_last + 1'b1);
    end else begin
      pick = request & (~request + 1'b1);
    end
  end

  assign push  = space && request != '0;
  assign grant = push ? pick : '0;

  always_comb begin
    pick_index = '0;
    push_req   = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (pick[engine]) begin
        pick_index = ENGINE_W'(engine);
        push_req   = offered[engine];
      end
    end
  end

  assign lock.ready  = grant[ENGINE_W'(ENG_LOCK)];
  assign maint.ready = grant[ENGINE_W'(ENG_MAINT)];
  assign scrub.ready = grant[ENGINE_W'(ENG_SCRUB)];

  // blocking level, held while an older source waits for the same resource
  always_comb begin
    case (block_reason)
      RSN_MSHR_FULL:    wake_select = stat.wake.mshr_free;
      RSN_QUOTA:        wake_select = stat.wake.quota_free[block_part];
      RSN_TARGETS_FULL: wake_select = !stat.wake.mshr_busy[block_mshr];
      RSN_LINE_BUSY:    wake_select = !stat.wake.mshr_busy[block_mshr];
      RSN_EB_FULL:      wake_select = stat.wake.eb_free;
      RSN_CORRECT_BUSY: wake_select = stat.wake.correct_free;
      default:          wake_select = 1'b1;
    endcase
    if (stat.wake.behind[$clog2(NUM_SOURCES)'(SRC_ENGINE)] && block_reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL}) begin
      wake_select = 1'b0;
    end
  end

  // The selected level is registered once more, so the bank's wake registers reach no output of
  // the unit through logic. A blocked queue then wakes one cycle later than the bank shows the
  // level, and the cycle after a reject is always silent, since the level was selected for the
  // old reason.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_level <= 1'b0;
    end else if (reject) begin
      wake_level <= 1'b0;
    end else begin
      wake_level <= wake_select;
    end
  end

  // An idle queue shows the request being pushed in the same cycle, so a queue of DEPTH 4 keeps
  // up one request per cycle over the four cycles from stage A to the accept at D.
  assign engine_q.valid = (pending || push) && (!blocked || wake_level);
  assign engine_q.req   = pending ? entry[issue_ptr[INDEX_W-1:0]] : push_req;

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail         <= '0;
      issue_ptr    <= '0;
      commit_ptr   <= '0;
      last_grant   <= LAST_ENGINE;
      blocked      <= 1'b0;
      block_reason <= RSN_NONE;
      block_mshr   <= '0;
      block_part   <= '0;
    end else begin
      if (push) begin
        tail       <= tail + 1'b1;
        last_grant <= pick_index;
      end
      if (accept) begin
        commit_ptr <= commit_ptr + 1'b1;
      end

      // the rewind wins over an issue in the cycle of the reject, which the bank kills
      if (reject) begin
        issue_ptr    <= commit_ptr;
        blocked      <= 1'b1;
        block_reason <= stat.dres.reason;
        block_mshr   <= stat.dres.mshr;
        block_part   <= committed_part;
      end else if (engine_q.issue) begin
        issue_ptr <= issue_ptr + 1'b1;
        blocked   <= 1'b0;
      end
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entry[tail[INDEX_W-1:0]] <= push_req;
    end
  end

endmodule
