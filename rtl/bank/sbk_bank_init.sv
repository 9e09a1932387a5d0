module sbk_bank_init
  import sbk_pkg::*;
#(
    parameter int unsigned SETS_PER_BANK = 256
) (
    input logic clk,
    input logic rst_n,

    // one tag and LRU row per cycle
    output logic             sweep_valid,
    output logic [SET_W-1:0] sweep_set,
    output logic             done
);

  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS_PER_BANK - 1);

  typedef enum logic [1:0] {
    SWEEP_START = 2'd0,
    SWEEP_ROWS  = 2'd1,
    SWEEP_DONE  = 2'd2
  } sweep_state_e;

  sweep_state_e             state_q;
  logic         [SET_W-1:0] set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SWEEP_START;
      set_q   <= '0;
    end else begin
      case (state_q)
        SWEEP_START: state_q <= SWEEP_ROWS;
        SWEEP_ROWS: begin
          set_q <= set_q + 1'b1;
          if (set_q == LAST_SET) state_q <= SWEEP_DONE;
        end
        default: state_q <= SWEEP_DONE;
      endcase
    end
  end

  assign sweep_valid = state_q == SWEEP_ROWS;
  assign sweep_set   = set_q;
  assign done        = state_q == SWEEP_DONE;

endmodule
