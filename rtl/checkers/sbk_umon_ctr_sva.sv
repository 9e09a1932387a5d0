module sbk_umon_ctr_sva
  import sbk_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     init_done,
    input logic [UMON_SLOTS-1:0]                                    bind_write,
    input logic                                                     epoch_end,
    input logic [UMON_SLOTS-1:0][UMON_COUNTERS-1:0][UMON_CNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // shortest epoch
  localparam int unsigned MIN_EPOCH = 65536;

  int unsigned since_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_epoch <= 0;
    end else if (epoch_end) begin
      since_epoch <= 1;
    end else if (init_done && since_epoch < MIN_EPOCH) begin
      since_epoch <= since_epoch + 1;
    end
  end

  epoch_end_after_init :
  assert property (epoch_end |-> init_done)
  else $error("sbk_umon_ctr: epoch end before init_done");

  epoch_not_short :
  assert property (epoch_end |-> since_epoch >= MIN_EPOCH - 1)
  else $error("sbk_umon_ctr: epoch of %0d cycles", since_epoch + 1);

  // a counter only grows, halves at the epoch end or clears on a bind write
  for (genvar slot = 0; slot < UMON_SLOTS; slot++) begin : g_slot
    for (genvar index = 0; index < UMON_COUNTERS; index++) begin : g_counter
      counter_never_wraps :
      assert property (!bind_write[slot] && !epoch_end |=> count[slot][index] >= $past(
          count[slot][index]
      ))
      else $error("sbk_umon_ctr: counter %0d of slot %0d fell", index, slot);

      counter_halves :
      assert property (!bind_write[slot] && epoch_end |=> count[slot][index] >= ($past(
          count[slot][index]
      ) >> 1) && count[slot][index] <= ($past(
          count[slot][index]
      ) >> 1) + UMON_CNT_W'(MAX_BANKS))
      else $error("sbk_umon_ctr: counter %0d of slot %0d not halved", index, slot);

      counter_clears :
      assert property (bind_write[slot] |=> count[slot][index] == '0)
      else $error("sbk_umon_ctr: counter %0d of slot %0d not cleared", index, slot);
    end
  end

endmodule
