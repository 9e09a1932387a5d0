module sbk_pf_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] slot_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready  = count_q != COUNT_W'(DEPTH);
  assign out_valid = count_q != '0;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = slot_q[0];
  assign count     = count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // slots, oldest in slot 0
  // The first free slot takes the input in every cycle, pushed or not, and only the count follows
  // the push, so the slot writes wait for neither the push nor anything behind it. Both outcomes
  // of the pop are formed first, and the pop picks one last.
  for (genvar index = 0; index < DEPTH; index++) begin : g_slot
    logic [WIDTH-1:0] kept;
    logic [WIDTH-1:0] shifted;

    assign kept = (count_q == COUNT_W'(index)) ? in_data : slot_q[index];

    if (index + 1 < DEPTH) begin : g_shift
      assign shifted = (count_q == COUNT_W'(index + 1)) ? in_data : slot_q[index+1];
    end else begin : g_last
      assign shifted = slot_q[index];
    end

    always_ff @(posedge clk) begin
      slot_q[index] <= pop ? shifted : kept;
    end
  end

endmodule
