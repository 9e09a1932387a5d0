module sbk_eng_track
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter logic [PORT_W-1:0] ENGINE = ENG_LOCK,
    parameter int unsigned COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic         [NUM_BANKS-1:0] push,
    input sbk_eng_rsp_t [NUM_BANKS-1:0] rsp,

    // every pushed request has its final result
    output logic idle
);

  logic [NUM_BANKS-1:0][COUNT_W-1:0] outstanding;
  logic [NUM_BANKS-1:0]              final_result;
  logic [NUM_BANKS-1:0]              bank_idle;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign final_result[b] = rsp[b].valid && rsp[b].engine == ENGINE && !rsp[b].pending;
    assign bank_idle[b] = outstanding[b] == '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[b] <= '0;
      end else if (push[b] && !final_result[b]) begin
        outstanding[b] <= outstanding[b] + 1'b1;
      end else if (!push[b] && final_result[b]) begin
        outstanding[b] <= outstanding[b] - 1'b1;
      end
    end
  end

  assign idle = &bank_idle;

endmodule
