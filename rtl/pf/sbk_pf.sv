module sbk_pf
  import sbk_pkg::*;
  import sbk_pf_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_PARTITIONS = 16,
    parameter int unsigned PF_STREAMS     = 8
) (
    input logic clk,
    input logic rst_n,

    // registered copies of the ports' queue pushes
    input sbk_pf_train_t [NUM_PORTS-1:0] train,

    // bank events: pf_issued, pf_useful and pf_part are used
    input sbk_perf_evt_t [NUM_BANKS-1:0] perf,

    // epoch end of the monitor counter block, one cycle
    input logic epoch_end,

    sbk_pfctl_if.pf ctl,

    // prefetch queue of each bank into its arbiter
    sbk_queue_if.source pf_q[NUM_BANKS]
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned CAND_W = $bits(sbk_pf_cand_t);
  localparam int unsigned CAND_COUNT_W = $clog2(PF_CANDIDATES + 1);

  // Boundary registers. CNT_CLEAR is taken as it comes, so that the counters clear in the same
  // cycle as HIT, MISS and WB and drop the events that the bank reported one cycle before.
  sbk_pf_train_t [NUM_PORTS-1:0] train_q;
  logic [NUM_BANKS-1:0] issued_q;
  logic [NUM_BANKS-1:0] useful_q;
  logic [NUM_BANKS-1:0][PART_W-1:0] event_part_q;
  logic epoch_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      train_q      <= '0;
      issued_q     <= '0;
      useful_q     <= '0;
      event_part_q <= '0;
      epoch_end_q  <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        train_q[port]       <= train[port];
        train_q[port].valid <= train[port].valid && ctl.enable;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        issued_q[bank]     <= perf[bank].pf_issued;
        useful_q[bank]     <= perf[bank].pf_useful;
        event_part_q[bank] <= perf[bank].pf_part;
      end
      epoch_end_q <= epoch_end;
    end
  end

  // stream tables and candidate buffers
  logic [MAX_PARTS-1:0][PF_LEVEL_W-1:0] level;
  logic [NUM_PORTS-1:0] trigger;
  logic [NUM_PORTS-1:0][PART_W-1:0] trigger_part;
  logic [NUM_PORTS-1:0] send;
  logic [NUM_PORTS-1:0] room;
  sbk_pf_cand_t [NUM_PORTS-1:0] send_cand;
  logic [NUM_PORTS-1:0] head_valid;
  sbk_pf_cand_t [NUM_PORTS-1:0] head;
  logic [NUM_PORTS-1:0] take;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_take;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [CAND_COUNT_W-1:0] unused_count;

    sbk_pf_stream #(
        .PF_STREAMS(PF_STREAMS)
    ) u_stream (
        .clk         (clk),
        .rst_n       (rst_n),
        .train       (train_q[port]),
        .level       (level),
        .room        (room[port]),
        .trigger     (trigger[port]),
        .trigger_part(trigger_part[port]),
        .send        (send[port]),
        .send_cand   (send_cand[port])
    );

    sbk_pf_fifo #(
        .DEPTH(PF_CANDIDATES),
        .WIDTH(CAND_W)
    ) u_candidates (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (send[port]),
        .in_ready (room[port]),
        .in_data  (send_cand[port]),
        .out_valid(head_valid[port]),
        .out_ready(take[port]),
        .out_data (head[port]),
        .count    (unused_count)
    );

    always_comb begin
      take[port] = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        take[port] = take[port] || bank_take[bank][port];
      end
    end
  end

  // bank queues
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    sbk_pf_queue #(
        .BANK_INDEX(bank),
        .BANK_BITS (BANK_BITS)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .head_valid(head_valid),
        .head      (head),
        .take      (bank_take[bank]),
        .pf_q      (pf_q[bank])
    );
  end

  // levels and counters
  sbk_pf_throttle #(
      .NUM_BANKS     (NUM_BANKS),
      .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_throttle (
      .clk         (clk),
      .rst_n       (rst_n),
      .trigger     (trigger),
      .trigger_part(trigger_part),
      .issued      (issued_q),
      .useful      (useful_q),
      .event_part  (event_part_q),
      .epoch_end   (epoch_end_q),
      .cnt_clear   (ctl.cnt_clear),
      .high        (ctl.high),
      .low         (ctl.low),
      .min_level   (ctl.min_level),
      .max_level   (ctl.max_level),
      .level       (level),
      .read_index  (ctl.read_index),
      .read_data   (ctl.read_data)
  );

  assign ctl.level = level;

endmodule
