module sbk_pf_layout
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16,
    parameter int unsigned PF_STREAMS     = 8
) (
    input logic clk,
    input logic rst_n,

    // training records of the ports
    input sbk_pf_train_t [NUM_PORTS-1:0] train,

    // bank events
    input sbk_perf_evt_t [NUM_BANKS-1:0] perf,

    // epoch end of the monitor counter block
    input logic umon_epoch_end,

    // settings, levels and counters of the register block
    input  logic                                      pfctl_enable,
    input  logic [PF_THRESHOLD_W-1:0]                 pfctl_high,
    input  logic [PF_THRESHOLD_W-1:0]                 pfctl_low,
    input  logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pfctl_min_level,
    input  logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pfctl_max_level,
    input  logic                                      pfctl_cnt_clear,
    output logic [     MAX_PARTS-1:0][PF_LEVEL_W-1:0] pfctl_level,
    input  logic [          PART_W:0]                 pfctl_read_index,
    output logic [    APB_DATA_W-1:0]                 pfctl_read_data,

    // prefetch queue of each bank, into the front end's arbiters
    output logic     [NUM_BANKS-1:0] pf_q_valid,
    output sbk_req_t [NUM_BANKS-1:0] pf_q_req,
    input  logic     [NUM_BANKS-1:0] pf_q_issue
);

  sbk_pfctl_if pfctl ();
  sbk_queue_if pf_q[NUM_BANKS] ();

  assign pfctl.enable     = pfctl_enable;
  assign pfctl.high       = pfctl_high;
  assign pfctl.low        = pfctl_low;
  assign pfctl.min_level  = pfctl_min_level;
  assign pfctl.max_level  = pfctl_max_level;
  assign pfctl.cnt_clear  = pfctl_cnt_clear;
  assign pfctl_level      = pfctl.level;
  assign pfctl.read_index = pfctl_read_index;
  assign pfctl_read_data  = pfctl.read_data;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign pf_q_valid[b] = pf_q[b].valid;
    assign pf_q_req[b]   = pf_q[b].req;
    assign pf_q[b].issue = pf_q_issue[b];
  end

  sbk_pf #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .PF_STREAMS    (PF_STREAMS)
  ) u_pf (
      .clk      (clk),
      .rst_n    (rst_n),
      .train    (train),
      .perf     (perf),
      .epoch_end(umon_epoch_end),
      .ctl      (pfctl),
      .pf_q     (pf_q)
  );

endmodule
