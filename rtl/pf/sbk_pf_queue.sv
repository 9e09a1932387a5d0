module sbk_pf_queue
  import sbk_pkg::*;
  import sbk_pf_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned BANK_BITS  = 2
) (
    input logic clk,
    input logic rst_n,

    // heads of the ports' candidate buffers
    input logic         [NUM_PORTS-1:0] head_valid,
    input sbk_pf_cand_t [NUM_PORTS-1:0] head,

    // the head of this port leaves its buffer
    output logic [NUM_PORTS-1:0] take,

    sbk_queue_if.source pf_q
);

  localparam int unsigned COUNT_W = $clog2(PF_QUEUE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(PF_QUEUE_DEPTH);
  localparam int unsigned UPPER_W = LINE_ADDR_W - BANK_BITS;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
    logic [PORT_W-1:0]      port;
  } slot_t;

  // Every line of this queue holds the bank's index in its low bits, so the slots and the
  // filter keep only the bits above it, and the index is put back where they are read.
  typedef struct packed {
    logic [UPPER_W-1:0] upper;
    logic [PART_W-1:0]  part;
    logic [PORT_W-1:0]  port;
  } stored_t;

  function automatic logic [LINE_ADDR_W-1:0] own_line(input logic [UPPER_W-1:0] upper);
    return (LINE_ADDR_W'(upper) << BANK_BITS) | LINE_ADDR_W'(BANK_INDEX);
  endfunction

  logic [COUNT_W-1:0] count_q;
  logic unused_ready;
  logic [PF_FILTER_LINES-1:0][UPPER_W-1:0] filter_q;
  logic [PF_FILTER_LINES-1:0] filter_valid_q;
  logic [PORT_W-1:0] pointer_q;

  // round robin pick from the pointer on
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] request_upper;
  logic [NUM_PORTS-1:0] picked;
  logic [PORT_W-1:0] picked_port;
  slot_t candidate;
  logic [UPPER_W-1:0] candidate_upper;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request[port] = head_valid[port] &&
          line_bank(head[port].line, BANK_BITS) == BANK_W'(BANK_INDEX);
      request_upper[port] = request[port] && PORT_W'(port) >= pointer_q;
    end
    if (|request_upper) begin
      picked = request_upper & (~request_upper + 1'b1);
    end else begin
      picked = request & (~request + 1'b1);
    end
    picked_port = '0;
    candidate   = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (picked[port]) begin
        picked_port    = picked_port | PORT_W'(port);
        candidate.line = candidate.line | head[port].line;
        candidate.part = candidate.part | head[port].part;
      end
    end
    candidate.port = picked_port;
  end

  assign take = picked;
  assign candidate_upper = candidate.line[LINE_ADDR_W-1:BANK_BITS];

  // filter of the last lines taken
  logic in_filter;
  logic push;
  logic pop;

  always_comb begin
    in_filter = 1'b0;
    for (int index = 0; index < PF_FILTER_LINES; index++) begin
      in_filter = in_filter || (filter_valid_q[index] && filter_q[index] == candidate_upper);
    end
  end

  assign push = |picked && count_q != FULL && !in_filter;
  assign pop  = pf_q.issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (|picked) begin
      pointer_q <= (picked_port == PORT_W'(NUM_PORTS - 1)) ? '0 : picked_port + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_valid_q <= '0;
    end else if (push) begin
      filter_valid_q <= {filter_valid_q[PF_FILTER_LINES-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      filter_q <= {filter_q[PF_FILTER_LINES-2:0], candidate_upper};
    end
  end

  // queue
  stored_t pushed;
  stored_t head_slot;

  assign pushed = '{upper: candidate_upper, part: candidate.part, port: candidate.port};

  sbk_pf_fifo #(
      .DEPTH(PF_QUEUE_DEPTH),
      .WIDTH($bits(stored_t))
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_ready),
      .in_data  (pushed),
      .out_valid(pf_q.valid),
      .out_ready(pop),
      .out_data (head_slot),
      .count    (count_q)
  );

  // offer
  always_comb begin
    pf_q.req      = '0;
    pf_q.req.op   = OP_PREFETCH;
    pf_q.req.line = own_line(head_slot.upper);
    pf_q.req.part = head_slot.part;
    pf_q.req.port = head_slot.port;
  end

endmodule
