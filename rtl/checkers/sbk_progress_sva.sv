module sbk_progress_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned MSHRS_PER_BANK = 16,
    // open bursts of one ID tracked at once, as in the order checker of the port
    parameter int unsigned READ_DEPTH     = 32,
    parameter int unsigned WRITE_DEPTH    = 64
) (
    input logic clk,
    input logic rst_n,

    // slave ports
    input logic [       NUM_PORTS-1:0] s_awvalid,
    input logic [       NUM_PORTS-1:0] s_awready,
    input logic [NUM_PORTS*S_ID_W-1:0] s_awid,
    input logic [NUM_PORTS*ADDR_W-1:0] s_awaddr,
    input logic [     NUM_PORTS*8-1:0] s_awlen,
    input logic [     NUM_PORTS*3-1:0] s_awsize,
    input logic [     NUM_PORTS*2-1:0] s_awburst,
    input logic [       NUM_PORTS-1:0] s_wvalid,
    input logic [       NUM_PORTS-1:0] s_wready,
    input logic [       NUM_PORTS-1:0] s_wlast,
    input logic [       NUM_PORTS-1:0] s_bvalid,
    input logic [       NUM_PORTS-1:0] s_bready,
    input logic [NUM_PORTS*S_ID_W-1:0] s_bid,
    input logic [       NUM_PORTS-1:0] s_arvalid,
    input logic [       NUM_PORTS-1:0] s_arready,
    input logic [NUM_PORTS*S_ID_W-1:0] s_arid,
    input logic [NUM_PORTS*ADDR_W-1:0] s_araddr,
    input logic [     NUM_PORTS*8-1:0] s_arlen,
    input logic [     NUM_PORTS*3-1:0] s_arsize,
    input logic [     NUM_PORTS*2-1:0] s_arburst,
    input logic [       NUM_PORTS-1:0] s_rvalid,
    input logic [       NUM_PORTS-1:0] s_rready,
    input logic [NUM_PORTS*S_ID_W-1:0] s_rid,
    input logic [       NUM_PORTS-1:0] s_rlast,

    // downstream master
    input logic              m_awvalid,
    input logic [M_ID_W-1:0] m_awid,
    input logic              m_bvalid,
    input logic              m_bready,
    input logic [M_ID_W-1:0] m_bid,
    input logic              m_arvalid,
    input logic [M_ID_W-1:0] m_arid,
    input logic              m_rvalid,
    input logic              m_rready,
    input logic [M_ID_W-1:0] m_rid,
    input logic              m_rlast,

    input logic [NUM_PORTS:0][WEIGHT_W-1:0] weight
);

  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam int unsigned M_IDS = 2 ** M_ID_W;
  localparam int unsigned READ_INDEX_W = $clog2(READ_DEPTH);
  localparam int unsigned WRITE_INDEX_W = $clog2(WRITE_DEPTH);
  localparam int unsigned TIME_W = 32;
  localparam int unsigned UNITS_W = 16;
  localparam int unsigned SOURCES = NUM_PORTS + 1;
  localparam int unsigned CORRECTION_SLOTS = 2;
  localparam int unsigned GRANT_CYCLES = 4;
  localparam int unsigned HIT_LATENCY = 8;
  // from a free unit to its first waiter's request decided at D, past one arbiter round: the wake
  // registers of the bank and of the engine queue, stages A to C and the holds at D
  localparam int unsigned TRIP_EXTRA = 8;

  // line requests of a burst, as the splitter forms them (an upper bound for WRAP)
  function automatic logic [UNITS_W-1:0] burst_lines(input logic [ADDR_W-1:0] addr,
                                                     input logic [7:0] len, input logic [2:0] size,
                                                     input logic [1:0] burst);
    logic [ADDR_W:0] first_byte;
    logic [ADDR_W:0] total;
    logic [ADDR_W-OFFSET_W:0] first_line;
    logic [ADDR_W-OFFSET_W:0] last_line;
    total = (ADDR_W + 1)'(len) + 1'b1 << size;
    first_byte = (ADDR_W + 1)'(addr) >> size << size;
    first_line = first_byte[ADDR_W:OFFSET_W];
    last_line = (ADDR_W - OFFSET_W + 1)'((first_byte + total - 1'b1) >> OFFSET_W);
    if (burst == 2'b00) return UNITS_W'(len) + 1'b1;
    if (burst == 2'b10 && total <= (ADDR_W + 1)'(LINE_BYTES)) return UNITS_W'(1);
    if (burst == 2'b10) return UNITS_W'(total >> OFFSET_W) + 1'b1;
    return UNITS_W'(last_line - first_line) + 1'b1;
  endfunction

  // Cycles in which a master holds up its own port do not count. The response router takes every
  // response without backpressure, so a stalled port delays no other port.
  logic [NUM_PORTS-1:0][       8:0] w_owed;
  logic [NUM_PORTS-1:0]             master_stall;
  logic [   TIME_W-1:0]             now;
  logic [NUM_PORTS-1:0][TIME_W-1:0] tick;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      master_stall[port] = (s_rvalid[port] && !s_rready[port])
          || (s_bvalid[port] && !s_bready[port])
          || (!w_owed[port][8] && w_owed[port] != '0 && !s_wvalid[port]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_owed <= '0;
      now    <= '0;
      tick   <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        w_owed[port] <= w_owed[port] + 9'(s_awvalid[port] && s_awready[port])
            - 9'(s_wvalid[port] && s_wready[port] && s_wlast[port]);
        if (!master_stall[port]) tick[port] <= tick[port] + 1'b1;
      end
      now <= now + 1'b1;
    end
  end

  // Memory answer time, from the first cycle of AR or AW valid to the last R beat or the B.
  // The largest seen so far, and the age of every open transaction, stand for M.
  logic [ M_IDS-1:0]             read_pending;
  logic [ M_IDS-1:0]             write_pending;
  logic [ M_IDS-1:0][TIME_W-1:0] read_start;
  logic [ M_IDS-1:0][TIME_W-1:0] write_start;
  logic [TIME_W-1:0]             memory_seen;
  logic [TIME_W-1:0]             memory_latency;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending  <= '0;
      write_pending <= '0;
      memory_seen   <= '0;
    end else begin
      if (m_arvalid && !read_pending[m_arid]) begin
        read_pending[m_arid] <= 1'b1;
        read_start[m_arid]   <= now;
      end
      if (m_awvalid && !write_pending[m_awid]) begin
        write_pending[m_awid] <= 1'b1;
        write_start[m_awid]   <= now;
      end
      if (m_rvalid && m_rready && m_rlast) read_pending[m_rid] <= 1'b0;
      if (m_bvalid && m_bready) write_pending[m_bid] <= 1'b0;
      memory_seen <= memory_latency;
    end
  end

  always_comb begin
    memory_latency = memory_seen;
    for (int id = 0; id < M_IDS; id++) begin
      if (read_pending[id] && now - read_start[id] + 1'b1 > memory_latency) begin
        memory_latency = now - read_start[id] + 1'b1;
      end
      if (write_pending[id] && now - write_start[id] + 1'b1 > memory_latency) begin
        memory_latency = now - write_start[id] + 1'b1;
      end
    end
  end

  // the largest weights since reset
  logic [WEIGHT_W+2:0] weight_sum;
  logic [WEIGHT_W+2:0] weight_max;

  always_comb begin
    weight_sum = '0;
    for (int source = 0; source < SOURCES; source++) begin
      weight_sum = weight_sum + (WEIGHT_W + 3)'(weight[source]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) weight_max <= (WEIGHT_W + 3)'(SOURCES);
    else if (weight_sum > weight_max) weight_max <= weight_sum;
  end

  // The bound on a burst is LINE + units x UNIT cycles, where units counts the line requests of
  // the burst and of every burst of its port still open when it was accepted. It rests on the
  // banks' wait orders and the buffer's ownership (doc/interface.rst, Progress bound), not on who
  // wins the arbitration: a refused source is served after the sources that waited longer for the
  // same resource, and a bank's first waiter for the buffer within one ownership of every other
  // bank. The terms are wide, because they multiply worst cases.
  localparam int unsigned BOUND_W = 64;
  localparam int unsigned ALLOC_SOURCES = NUM_PORTS + 1;
  localparam int unsigned EB_SOURCES = NUM_PORTS + 2;

  logic [BOUND_W-1:0] mem;
  logic [BOUND_W-1:0] round;
  logic [BOUND_W-1:0] trip;
  logic [BOUND_W-1:0] eb_free_time;
  logic [BOUND_W-1:0] tenure;
  logic [BOUND_W-1:0] eb_wait;
  logic [BOUND_W-1:0] fill_time;
  logic [BOUND_W-1:0] miss;
  logic [BOUND_W-1:0] alloc_wait;
  logic [BOUND_W-1:0] line_time;
  logic [BOUND_W-1:0] unit_time;

  localparam logic [BOUND_W-1:0] K = BOUND_W'(MSHRS_PER_BANK);
  localparam logic [BOUND_W-1:0] NB = BOUND_W'(NUM_BANKS);
  localparam logic [BOUND_W-1:0] EBB = BOUND_W'(EB_ENTRIES * BEATS_PER_LINE);
  localparam logic [BOUND_W-1:0] T = BOUND_W'(MAX_TARGETS);
  localparam logic [BOUND_W-1:0] B = BOUND_W'(BEATS_PER_LINE);

  assign mem = BOUND_W'(memory_latency);
  assign round = BOUND_W'(GRANT_CYCLES) * (BOUND_W'(weight_max) + K + BOUND_W'(CORRECTION_SLOTS));
  assign trip = round + BOUND_W'(TRIP_EXTRA);
  assign eb_free_time = EBB + mem + T;
  assign tenure = eb_free_time + 2 * trip;
  assign eb_wait = BOUND_W'(EB_SOURCES) * NB * tenure;
  assign fill_time = K * (eb_wait + trip);
  assign miss = 2 * mem + NB * K + fill_time + T + trip;
  assign alloc_wait = BOUND_W'(2 * ALLOC_SOURCES) * (miss + trip);
  assign line_time = BOUND_W'(HIT_LATENCY) + round;
  assign unit_time = 2 * trip + ((alloc_wait > eb_wait) ? alloc_wait : eb_wait) + 2 * miss + B;

  function automatic logic [BOUND_W-1:0] bound(input logic [UNITS_W-1:0] lines);
    return line_time + BOUND_W'(lines) * unit_time;
  endfunction

  // open bursts of each port, in acceptance order within an ID
  logic [NUM_PORTS-1:0][UNITS_W-1:0] open_units;
  logic [NUM_PORTS-1:0]              read_late;
  logic [NUM_PORTS-1:0]              write_late;
  logic [NUM_PORTS-1:0]              read_room;
  logic [NUM_PORTS-1:0]              write_room;
  logic [NUM_PORTS-1:0][ TIME_W-1:0] oldest;
  logic [NUM_PORTS-1:0][BOUND_W-1:0] closest;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                                               ar_take;
    logic                                               r_done;
    logic                                               aw_take;
    logic                                               b_done;
    logic [ S_ID_W-1:0]                                 ar_id;
    logic [ S_ID_W-1:0]                                 r_id;
    logic [ S_ID_W-1:0]                                 aw_id;
    logic [ S_ID_W-1:0]                                 b_id;
    logic [UNITS_W-1:0]                                 ar_units;
    logic [UNITS_W-1:0]                                 aw_units;
    logic [NUM_IDS-1:0][   READ_DEPTH-1:0][ TIME_W-1:0] read_stamp;
    logic [NUM_IDS-1:0][   READ_DEPTH-1:0][UNITS_W-1:0] read_units;
    logic [NUM_IDS-1:0][   READ_DEPTH-1:0][UNITS_W-1:0] read_own;
    logic [NUM_IDS-1:0][ READ_INDEX_W-1:0]              read_head;
    logic [NUM_IDS-1:0][ READ_INDEX_W-1:0]              read_tail;
    logic [NUM_IDS-1:0][   READ_INDEX_W:0]              read_open;
    logic [NUM_IDS-1:0][  WRITE_DEPTH-1:0][ TIME_W-1:0] write_stamp;
    logic [NUM_IDS-1:0][  WRITE_DEPTH-1:0][UNITS_W-1:0] write_units;
    logic [NUM_IDS-1:0][  WRITE_DEPTH-1:0][UNITS_W-1:0] write_own;
    logic [NUM_IDS-1:0][WRITE_INDEX_W-1:0]              write_head;
    logic [NUM_IDS-1:0][WRITE_INDEX_W-1:0]              write_tail;
    logic [NUM_IDS-1:0][  WRITE_INDEX_W:0]              write_open;
    logic [UNITS_W-1:0]                                 done_units;
    logic [UNITS_W-1:0]                                 open_after;

    assign ar_take = s_arvalid[port] && s_arready[port];
    assign r_done = s_rvalid[port] && s_rready[port] && s_rlast[port];
    assign aw_take = s_awvalid[port] && s_awready[port];
    assign b_done = s_bvalid[port] && s_bready[port];
    assign ar_id = s_arid[port*S_ID_W+:S_ID_W];
    assign r_id = s_rid[port*S_ID_W+:S_ID_W];
    assign aw_id = s_awid[port*S_ID_W+:S_ID_W];
    assign b_id = s_bid[port*S_ID_W+:S_ID_W];
    assign ar_units = burst_lines(
        s_araddr[port*ADDR_W+:ADDR_W], s_arlen[port*8+:8], s_arsize[port*3+:3], s_arburst[port*2+:2]
    );
    assign aw_units = burst_lines(
        s_awaddr[port*ADDR_W+:ADDR_W], s_awlen[port*8+:8], s_awsize[port*3+:3], s_awburst[port*2+:2]
    );

    assign open_after = open_units[port] + (ar_take ? ar_units : '0) + (aw_take ? aw_units : '0);

    always_comb begin
      done_units = '0;
      if (r_done) done_units = done_units + read_own[r_id][read_head[r_id]];
      if (b_done) done_units = done_units + write_own[b_id][write_head[b_id]];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_head        <= '0;
        read_tail        <= '0;
        read_open        <= '0;
        write_head       <= '0;
        write_tail       <= '0;
        write_open       <= '0;
        open_units[port] <= '0;
      end else begin
        // a burst accepted with a response of the port in the same cycle still counts it
        if (ar_take) begin
          read_stamp[ar_id][read_tail[ar_id]] <= tick[port];
          read_units[ar_id][read_tail[ar_id]] <= open_after;
          read_own[ar_id][read_tail[ar_id]]   <= ar_units;
          read_tail[ar_id]                    <= read_tail[ar_id] + 1'b1;
        end
        if (aw_take) begin
          write_stamp[aw_id][write_tail[aw_id]] <= tick[port];
          write_units[aw_id][write_tail[aw_id]] <= open_after;
          write_own[aw_id][write_tail[aw_id]]   <= aw_units;
          write_tail[aw_id]                     <= write_tail[aw_id] + 1'b1;
        end
        if (r_done) read_head[r_id] <= read_head[r_id] + 1'b1;
        if (b_done) write_head[b_id] <= write_head[b_id] + 1'b1;
        for (int id = 0; id < NUM_IDS; id++) begin
          read_open[id] <= read_open[id] + (READ_INDEX_W + 1)'(ar_take && ar_id == S_ID_W'(id))
              - (READ_INDEX_W + 1)'(r_done && r_id == S_ID_W'(id));
          write_open[id] <= write_open[id] + (WRITE_INDEX_W + 1)'(aw_take && aw_id == S_ID_W'(id))
              - (WRITE_INDEX_W + 1)'(b_done && b_id == S_ID_W'(id));
        end
        open_units[port] <= open_after - done_units;
      end
    end

    // A later burst of an ID cannot be answered before the oldest, so the oldest of each ID is
    // checked, and every burst is the oldest for at least the cycle of its response.
    logic [NUM_IDS-1:0][ TIME_W-1:0] read_age;
    logic [NUM_IDS-1:0][BOUND_W-1:0] read_limit;
    logic [NUM_IDS-1:0][ TIME_W-1:0] write_age;
    logic [NUM_IDS-1:0][BOUND_W-1:0] write_limit;

    always_comb begin
      read_late[port]  = 1'b0;
      write_late[port] = 1'b0;
      for (int id = 0; id < NUM_IDS; id++) begin
        read_age[id]    = tick[port] - read_stamp[id][read_head[id]];
        read_limit[id]  = bound(read_units[id][read_head[id]]);
        write_age[id]   = tick[port] - write_stamp[id][write_head[id]];
        write_limit[id] = bound(write_units[id][write_head[id]]);
        if (read_open[id] != '0 && BOUND_W'(read_age[id]) > read_limit[id]) read_late[port] = 1'b1;
        if (write_open[id] != '0 && BOUND_W'(write_age[id]) > write_limit[id]) begin
          write_late[port] = 1'b1;
        end
      end
      read_room[port]  = !ar_take || 32'(read_open[ar_id]) < READ_DEPTH;
      write_room[port] = !aw_take || 32'(write_open[aw_id]) < WRITE_DEPTH;
    end

    // the oldest and closest bursts of the run, for the test log
    logic [ TIME_W-1:0] cycle_oldest;
    logic [BOUND_W-1:0] cycle_closest;

    always_comb begin
      cycle_oldest  = oldest[port];
      cycle_closest = closest[port];
      for (int id = 0; id < NUM_IDS; id++) begin
        if (read_open[id] != '0 && read_age[id] > cycle_oldest) cycle_oldest = read_age[id];
        if (write_open[id] != '0 && write_age[id] > cycle_oldest) cycle_oldest = write_age[id];
        if (read_open[id] != '0 && read_limit[id] - BOUND_W'(read_age[id]) < cycle_closest) begin
          cycle_closest = read_limit[id] - BOUND_W'(read_age[id]);
        end
        if (write_open[id] != '0 && write_limit[id] - BOUND_W'(write_age[id]) < cycle_closest) begin
          cycle_closest = write_limit[id] - BOUND_W'(write_age[id]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        oldest[port]  <= '0;
        closest[port] <= '1;
      end else begin
        oldest[port]  <= cycle_oldest;
        closest[port] <= cycle_closest;
      end
    end

    tracking_room :
    assert property (@(posedge clk) disable iff (!rst_n) read_room[port] && write_room[port]);

    read_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !read_late[port])
    else $error("sbk_llc: port %0d holds a read burst past its progress bound", port);

    write_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !write_late[port])
    else $error("sbk_llc: port %0d holds a write burst past its progress bound", port);
  end

  final begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (oldest[port] != '0) begin
        $display("progress: port %0d oldest burst %0d cycles, least margin %0d, memory answer %0d",
                 port, oldest[port], closest[port], memory_seen);
        $display("progress: port %0d bound of one line alone %0d cycles", port, bound(1));
      end
    end
  end

endmodule
