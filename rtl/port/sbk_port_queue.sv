module sbk_port_queue
  import sbk_pkg::*;
  import sbk_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // new line requests
    input  logic      push,
    input  line_req_t push_req,
    output logic      space,

    // read request pushed this cycle, shown to an empty queue's arbiter at once
    input logic      bypass,
    input line_req_t bypass_req,

    // toward the bank arbiter
    output logic     valid,
    output sbk_req_t req,
    input  logic     issue,

    // stage D outcome and wake levels of the bank
    input sbk_dres_t dres,
    input sbk_wake_t wake,

    // write accepted at D gives its buffer slot back
    output logic               wslot_free,
    output logic [WSLOT_W-1:0] wslot_free_index
);

  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;

  line_req_t               entry           [QUEUE_DEPTH];
  logic      [  PTR_W-1:0] tail;
  logic      [  PTR_W-1:0] issue_ptr;
  logic      [  PTR_W-1:0] commit_ptr;
  logic      [  PTR_W-1:0] count;
  logic                    pending;
  logic                    own_result;
  logic                    accept;
  logic                    reject;
  line_req_t               presented;
  logic                    committed_write;
  logic      [WSLOT_W-1:0] committed_wslot;
  logic      [ PART_W-1:0] committed_part;
  logic                    blocked;
  reason_e                 block_reason;
  logic      [ MSHR_W-1:0] block_mshr;
  logic      [ PART_W-1:0] block_part;
  logic                    wake_level;

  assign count = tail - commit_ptr;
  assign pending = tail != issue_ptr;
  assign own_result = dres.valid && dres.src == SRC_W'(PORT_INDEX);
  assign accept = own_result && dres.accept;
  assign reject = own_result && !dres.accept;
  assign committed_write = entry[commit_ptr[INDEX_W-1:0]].write;
  assign committed_wslot = entry[commit_ptr[INDEX_W-1:0]].wslot;
  assign committed_part = entry[commit_ptr[INDEX_W-1:0]].part;

  // An empty queue shows a read being pushed, so it reaches the arbiter in the cycle the burst
  // splitter makes it, as the hit latency needs. A write is shown from the next cycle, which keeps
  // the write collector off the path into the bank.
  assign presented = pending ? entry[issue_ptr[INDEX_W-1:0]] : bypass_req;

  // blocking level, held while an older source waits for the same resource
  always_comb begin
    case (block_reason)
      RSN_MSHR_FULL:    wake_level = wake.mshr_free;
      RSN_QUOTA:        wake_level = wake.quota_free[block_part];
      RSN_TARGETS_FULL: wake_level = !wake.mshr_busy[block_mshr];
      RSN_LINE_BUSY:    wake_level = !wake.mshr_busy[block_mshr];
      RSN_EB_FULL:      wake_level = wake.eb_free;
      RSN_CORRECT_BUSY: wake_level = wake.correct_free;
      default:          wake_level = 1'b1;
    endcase
    if (wake.behind[PORT_INDEX] && block_reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL}) begin
      wake_level = 1'b0;
    end
  end

  assign valid = (pending || bypass) && (!blocked || wake_level);

  // request record
  always_comb begin
    req           = '0;
    req.op        = presented.write ? OP_WRITE : OP_READ;
    req.line      = presented.line;
    req.part      = presented.part;
    req.port      = PORT_W'(PORT_INDEX);
    req.axi_id    = presented.axi_id;
    req.rtag      = RTAG_W'(presented.rtag);
    req.wslot     = presented.wslot;
    req.excl      = presented.excl;
    req.full_line = presented.full_line;
    req.scope     = SCOPE_LINE;
  end

  assign wslot_free = accept && committed_write;
  assign wslot_free_index = committed_wslot;

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail         <= '0;
      issue_ptr    <= '0;
      commit_ptr   <= '0;
      blocked      <= 1'b0;
      block_reason <= RSN_NONE;
      block_mshr   <= '0;
      block_part   <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (accept) begin
        commit_ptr <= commit_ptr + 1'b1;
      end

      // A reject at D also kills whatever is entering A this cycle, so the rewind wins over issue.
      if (reject) begin
        issue_ptr    <= commit_ptr;
        blocked      <= 1'b1;
        block_reason <= dres.reason;
        block_mshr   <= dres.mshr;
        block_part   <= committed_part;
      end else if (issue) begin
        issue_ptr <= issue_ptr + 1'b1;
        blocked   <= 1'b0;
      end
    end
  end

  // Space is kept in a register, so the burst splitter's grant does not wait for the pointer
  // arithmetic. An accept at D always leaves room.
  logic space_q;

  assign space = space_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      space_q <= 1'b1;
    end else begin
      space_q <= accept || count != PTR_W'(push ? QUEUE_DEPTH - 1 : QUEUE_DEPTH);
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entry[tail[INDEX_W-1:0]] <= push_req;
    end
  end

endmodule
