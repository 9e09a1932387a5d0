module sbk_bank_rsp
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pipeline responses from E, space reserved at D
    input  logic                       pipe_push,
    input  sbk_rsp_t                   pipe_rsp,
    output logic     [RSP_COUNT_W-1:0] pipe_count,
    output logic                       pipe_space,

    // miss entry responses
    input  logic     mshr_push,
    input  sbk_rsp_t mshr_rsp,
    output logic     mshr_ready,

    // to the response router
    output logic     rsp_valid,
    output sbk_rsp_t rsp_line,
    input  logic     rsp_ready,

    // victim register
    input  logic         victim_reserve,
    input  logic         victim_load,
    input  sbk_eb_data_t victim_line,
    output logic         victim_busy,
    output logic         eb_data_valid,
    output sbk_eb_data_t eb_data,
    input  logic         eb_data_ready
);

  localparam int unsigned MSHR_FIFO_DEPTH = 2;
  localparam int unsigned MSHR_COUNT_W = $clog2(MSHR_FIFO_DEPTH + 1);

  logic                        pipe_valid;
  logic                        pipe_pop;
  sbk_rsp_t                    pipe_head;
  logic                        mshr_valid;
  logic                        mshr_pop;
  sbk_rsp_t                    mshr_head;
  // the response space is read from the FIFO's ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [MSHR_COUNT_W-1:0] mshr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sbk_fifo #(
      .DEPTH(RSP_FIFO_DEPTH),
      .WIDTH($bits(sbk_rsp_t))
  ) u_pipe_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_push),
      .in_ready (pipe_space),
      .in_data  (pipe_rsp),
      .out_valid(pipe_valid),
      .out_ready(pipe_pop),
      .out_data (pipe_head),
      .count    (pipe_count)
  );

  sbk_fifo #(
      .DEPTH(MSHR_FIFO_DEPTH),
      .WIDTH($bits(sbk_rsp_t))
  ) u_mshr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mshr_push),
      .in_ready (mshr_ready),
      .in_data  (mshr_rsp),
      .out_valid(mshr_valid),
      .out_ready(mshr_pop),
      .out_data (mshr_head),
      .count    (mshr_count)
  );

  // Alternate between the two heads when both wait. A head that is offered stays offered until
  // the router takes it.
  logic offer_q;
  logic offer_mshr_q;
  logic prefer_mshr_q;
  logic pick_mshr;

  always_comb begin
    if (offer_q) begin
      pick_mshr = offer_mshr_q;
    end else if (pipe_valid && mshr_valid) begin
      pick_mshr = prefer_mshr_q;
    end else begin
      pick_mshr = mshr_valid;
    end
  end

  assign rsp_valid = pipe_valid || mshr_valid;
  assign rsp_line  = pick_mshr ? mshr_head : pipe_head;
  assign pipe_pop  = rsp_valid && rsp_ready && !pick_mshr;
  assign mshr_pop  = rsp_valid && rsp_ready && pick_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q       <= 1'b0;
      offer_mshr_q  <= 1'b0;
      prefer_mshr_q <= 1'b0;
    end else begin
      offer_q      <= rsp_valid && !rsp_ready;
      offer_mshr_q <= pick_mshr;
      if (rsp_valid && rsp_ready) prefer_mshr_q <= !pick_mshr;
    end
  end

  // victim register, reserved at D and loaded at E
  logic reserved_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q    <= 1'b0;
      eb_data_valid <= 1'b0;
    end else begin
      if (victim_reserve) begin
        reserved_q <= 1'b1;
      end else if (eb_data_valid && eb_data_ready) begin
        reserved_q <= 1'b0;
      end
      if (victim_load) begin
        eb_data_valid <= 1'b1;
      end else if (eb_data_ready) begin
        eb_data_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (victim_load) eb_data <= victim_line;
  end

  assign victim_busy = reserved_q;

endmodule
