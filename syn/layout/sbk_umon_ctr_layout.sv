module sbk_umon_ctr_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // directory slices
    input sbk_umon_evt_t [NUM_BANKS-1:0] evt,

    // register block and allocation engine
    input  logic [  UMON_SLOTS-1:0]                                    umon_bind_enable,
    input  logic [  UMON_SLOTS-1:0][       PART_W-1:0]                 umon_bind_part,
    input  logic [  UMON_SLOTS-1:0]                                    umon_bind_write,
    input  logic [  APB_DATA_W-1:0]                                    umon_epoch_len,
    input  logic [ UMON_SLOT_W-1:0]                                    umon_read_slot,
    input  logic [UMON_INDEX_W-1:0]                                    umon_read_index,
    output logic [  UMON_CNT_W-1:0]                                    umon_read_data,
    output logic                                                       umon_epoch_end,
    output logic [  UMON_SLOTS-1:0][UMON_COUNTERS-1:0][UMON_CNT_W-1:0] umon_count
);

  sbk_umon_if umon ();

  assign umon.bind_enable = umon_bind_enable;
  assign umon.bind_part   = umon_bind_part;
  assign umon.bind_write  = umon_bind_write;
  assign umon.epoch_len   = umon_epoch_len;
  assign umon.read_slot   = umon_read_slot;
  assign umon.read_index  = umon_read_index;
  assign umon_read_data   = umon.read_data;
  assign umon_epoch_end   = umon.epoch_end;
  assign umon_count       = umon.count;

  sbk_umon_ctr #(
      .NUM_BANKS(NUM_BANKS)
  ) u_umon_ctr (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .evt      (evt),
      .umon     (umon)
  );

endmodule
