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
  logic                        pipe_store;
  sbk_rsp_t                    pipe_head;
  logic                        mshr_valid;
  logic                        mshr_pop;
  logic                        mshr_store;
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
      .in_valid (pipe_store),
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
      .in_valid (mshr_store),
      .in_ready (mshr_ready),
      .in_data  (mshr_rsp),
      .out_valid(mshr_valid),
      .out_ready(mshr_pop),
      .out_data (mshr_head),
      .count    (mshr_count)
  );

  // Output register. The router sees only registers, and a response pushed into an empty FIFO
  // goes straight into the register, so the hit latency is unchanged. The register adds a place
  // to the FIFO depth, which the space reserved at D does not count.
  logic     out_valid_q;
  sbk_rsp_t out_line_q;
  logic     prefer_mshr_q;
  logic     out_free;
  logic     pipe_offer;
  logic     mshr_offer;
  sbk_rsp_t pipe_next;
  sbk_rsp_t mshr_next;
  logic     pick_mshr;
  logic     load;

  assign out_free   = !out_valid_q || rsp_ready;
  assign pipe_offer = pipe_valid || pipe_push;
  assign mshr_offer = mshr_valid || mshr_push;
  assign pipe_next  = pipe_valid ? pipe_head : pipe_rsp;
  assign mshr_next  = mshr_valid ? mshr_head : mshr_rsp;

  // alternate between the two sides when both wait
  assign pick_mshr  = mshr_offer && (!pipe_offer || prefer_mshr_q);
  assign load       = out_free && (pipe_offer || mshr_offer);

  assign pipe_pop   = load && !pick_mshr && pipe_valid;
  assign mshr_pop   = load && pick_mshr && mshr_valid;
  assign pipe_store = pipe_push && !(load && !pick_mshr && !pipe_valid);
  assign mshr_store = mshr_push && !(load && pick_mshr && !mshr_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      prefer_mshr_q <= 1'b0;
    end else begin
      if (out_free) out_valid_q <= pipe_offer || mshr_offer;
      if (load && pipe_offer && mshr_offer) prefer_mshr_q <= !pick_mshr;
    end
  end

  always_ff @(posedge clk) begin
    if (load) out_line_q <= pick_mshr ? mshr_next : pipe_next;
  end

  assign rsp_valid = out_valid_q;
  assign rsp_line  = out_line_q;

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
