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

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
    logic [PORT_W-1:0]      port;
  } slot_t;

  slot_t [PF_QUEUE_DEPTH-1:0] slot_q;
  logic [COUNT_W-1:0] count_q;
  logic [PF_FILTER_LINES-1:0][LINE_ADDR_W-1:0] filter_q;
  logic [PF_FILTER_LINES-1:0] filter_valid_q;
  logic [PORT_W-1:0] pointer_q;

  // round robin pick from the pointer on
  logic [NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0] request_upper;
  logic [NUM_PORTS-1:0] picked;
  logic [PORT_W-1:0] picked_port;
  slot_t candidate;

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

  // filter of the last lines taken
  logic in_filter;
  logic push;
  logic pop;

  always_comb begin
    in_filter = 1'b0;
    for (int index = 0; index < PF_FILTER_LINES; index++) begin
      in_filter = in_filter || (filter_valid_q[index] && filter_q[index] == candidate.line);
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
      filter_q <= {filter_q[PF_FILTER_LINES-2:0], candidate.line};
    end
  end

  // queue, oldest in slot 0
  // The slots shift toward slot 0 on a pop, so that the offer comes straight from slot 0.
  logic [COUNT_W-1:0] write_slot;

  assign write_slot = pop ? count_q - 1'b1 : count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  for (genvar index = 0; index < PF_QUEUE_DEPTH; index++) begin : g_slot
    slot_t shifted;

    if (index + 1 < PF_QUEUE_DEPTH) begin : g_shift
      assign shifted = pop ? slot_q[index+1] : slot_q[index];
    end else begin : g_last
      assign shifted = slot_q[index];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_q[index] <= '0;
      end else if (push && write_slot == COUNT_W'(index)) begin
        slot_q[index] <= candidate;
      end else begin
        slot_q[index] <= shifted;
      end
    end
  end

  // offer
  always_comb begin
    pf_q.req      = '0;
    pf_q.req.op   = OP_PREFETCH;
    pf_q.req.line = slot_q[0].line;
    pf_q.req.part = slot_q[0].part;
    pf_q.req.port = slot_q[0].port;
  end

  assign pf_q.valid = count_q != '0;

endmodule
