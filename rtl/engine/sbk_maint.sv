module sbk_maint
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned SETS_PER_BANK = 256,
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    sbk_engctl_if.maint ctl,

    sbk_eng_if.engine req[NUM_BANKS],
    input sbk_eng_rsp_t [NUM_BANKS-1:0] rsp,
    input logic clean_busy
);

  localparam logic [1:0] OP_NONE = 2'd0;
  localparam logic [1:0] CMD_CLEAN = sbk_regs_pkg::REG_MAINT_CMD_OP_CLEAN;
  localparam logic [1:0] CMD_INVALIDATE = sbk_regs_pkg::REG_MAINT_CMD_OP_INVALIDATE;
  localparam logic [1:0] CMD_RANGE = sbk_regs_pkg::REG_MAINT_CMD_SCOPE_RANGE;
  localparam logic [1:0] CMD_SET_WAY = sbk_regs_pkg::REG_MAINT_CMD_SCOPE_SET_WAY;
  localparam logic [1:0] CMD_PARTITION = sbk_regs_pkg::REG_MAINT_CMD_SCOPE_PARTITION;
  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS_PER_BANK - 1);
  localparam logic [WAY_W-1:0] LAST_WAY = WAY_W'(NUM_WAYS - 1);

  // a command as written
  typedef struct packed {
    logic [1:0]        op;
    logic [1:0]        scope;
    logic [PART_W-1:0] part;
    logic [BANK_W-1:0] bank;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
  } maint_cmd_t;

  maint_cmd_t                                  written_cmd;
  logic                                        held;
  maint_cmd_t                                  held_cmd;
  logic                                        command_valid;
  maint_cmd_t                                  command;
  logic                                        well_formed;
  logic                                        in_build;
  logic                                        start;
  logic                                        start_walk;
  logic                                        start_range;
  logic                                        finish_now;
  logic                                        drained;
  logic                                        quiet;
  logic                                        finish_walk;
  logic                                        complete;

  logic                                        running;
  op_e                                         run_op;
  scope_e                                      run_scope;
  logic       [   PART_W-1:0]                  run_part;
  logic                                        done;
  logic                                        done_event;

  logic       [NUM_BANKS-1:0]                  range_busy;
  logic       [NUM_BANKS-1:0]                  range_active;
  logic       [NUM_BANKS-1:0][LINE_ADDR_W-1:0] range_line;
  logic       [NUM_BANKS-1:0]                  way_active;
  logic       [NUM_BANKS-1:0][      SET_W-1:0] way_set;
  logic       [NUM_BANKS-1:0][      WAY_W-1:0] way_index;
  logic                                        way_single;
  logic       [NUM_BANKS-1:0]                  valid;
  sbk_req_t   [NUM_BANKS-1:0]                  request;
  logic       [NUM_BANKS-1:0]                  push;
  logic                                        idle;
  logic                                        unused_fail;
  logic                                        unused_offset;

  assign unused_fail = ^rsp;

  // ranges walk whole lines
  assign unused_offset = ^{ctl.maint_start[OFFSET_W-1:0], ctl.maint_end[OFFSET_W-1:0]};

  assign written_cmd = '{
          op: ctl.maint_op,
          scope: ctl.maint_scope,
          part: ctl.maint_part,
          bank: ctl.maint_bank,
          set: ctl.maint_set,
          way: ctl.maint_way
      };

  // commands written during the reset sweep wait for its end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= 1'b0;
      held_cmd <= '0;
    end else if (init_done) begin
      held <= 1'b0;
    end else if (ctl.maint_cmd_valid && !held) begin
      held     <= 1'b1;
      held_cmd <= written_cmd;
    end
  end

  assign command_valid = init_done && (held || ctl.maint_cmd_valid);
  assign command = held ? held_cmd : written_cmd;

  // command decode
  assign well_formed = command.op != OP_NONE && command.scope inside {CMD_RANGE, CMD_SET_WAY,
                                                                      CMD_PARTITION};
  always_comb begin
    case (command.scope)
      CMD_SET_WAY:
      in_build = 32'(command.bank) < NUM_BANKS && 32'(command.set) < SETS_PER_BANK &&
          32'(command.way) < NUM_WAYS;
      CMD_PARTITION: in_build = 32'(command.part) < NUM_PARTITIONS;
      default: in_build = 1'b1;
    endcase
  end

  assign start = command_valid && well_formed && !running;
  assign start_walk = start && in_build;
  assign start_range = start_walk && command.scope == CMD_RANGE;
  assign finish_now = start && !in_build;

  // A clean reserves its eviction buffer entry at D, and the entry shows in clean_busy one or two
  // cycles later, so done waits for one drained cycle before it trusts a low clean_busy.
  assign drained = running && range_busy == '0 && way_active == '0 && idle;
  assign finish_walk = drained && quiet && !clean_busy;
  assign complete = finish_now || finish_walk;

  // command state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      run_op     <= OP_CLEAN;
      run_scope  <= SCOPE_LINE;
      run_part   <= '0;
      way_single <= 1'b0;
      quiet      <= 1'b0;
      done       <= 1'b0;
      done_event <= 1'b0;
    end else begin
      quiet      <= drained && !finish_walk;
      done_event <= complete;
      if (start_walk) begin
        running    <= 1'b1;
        run_part   <= command.part;
        way_single <= command.scope == CMD_SET_WAY;
        done       <= 1'b0;
        case (command.op)
          CMD_CLEAN:      run_op <= OP_CLEAN;
          CMD_INVALIDATE: run_op <= OP_INVAL;
          default:        run_op <= OP_CLEAN_INVAL;
        endcase
        case (command.scope)
          CMD_SET_WAY:   run_scope <= SCOPE_SET_WAY;
          CMD_PARTITION: run_scope <= SCOPE_PART;
          default:       run_scope <= SCOPE_LINE;
        endcase
      end else if (finish_walk) begin
        running <= 1'b0;
      end
      if (complete) begin
        done <= 1'b1;
      end
    end
  end

  // per-bank walkers
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam logic [BANK_W-1:0] BANK = BANK_W'(b);

    logic way_start;
    logic way_last;

    sbk_eng_walk #(
        .NUM_BANKS(NUM_BANKS),
        .SETS_PER_BANK(SETS_PER_BANK),
        .BANK_INDEX(b)
    ) u_walk (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (start_range),
        .all_sets  (1'b0),
        .first_line(ctl.maint_start[ADDR_W-1:OFFSET_W]),
        .last_line (ctl.maint_end[ADDR_W-1:OFFSET_W]),
        .stop      (1'b0),
        .busy      (range_busy[b]),
        .active    (range_active[b]),
        .line      (range_line[b]),
        .advance   (push[b] && range_active[b])
    );

    // set and way walk, way fastest, or the one way of a set/way command
    assign way_start = start_walk && (command.scope == CMD_PARTITION ||
                                      (command.scope == CMD_SET_WAY && command.bank == BANK));
    assign way_last = way_single || (way_set[b] == LAST_SET && way_index[b] == LAST_WAY);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        way_active[b] <= 1'b0;
        way_set[b]    <= '0;
        way_index[b]  <= '0;
      end else if (way_start) begin
        way_active[b] <= 1'b1;
        way_set[b]    <= (command.scope == CMD_SET_WAY) ? command.set : '0;
        way_index[b]  <= (command.scope == CMD_SET_WAY) ? command.way : '0;
      end else if (push[b] && way_active[b]) begin
        if (way_last) begin
          way_active[b] <= 1'b0;
        end else if (way_index[b] == LAST_WAY) begin
          way_set[b]   <= way_set[b] + 1'b1;
          way_index[b] <= '0;
        end else begin
          way_index[b] <= way_index[b] + 1'b1;
        end
      end
    end

    always_comb begin
      request[b]       = '0;
      request[b].op    = run_op;
      request[b].part  = run_part;
      request[b].port  = ENG_MAINT;
      request[b].scope = run_scope;
      request[b].way   = way_index[b];
      if (run_scope == SCOPE_LINE) begin
        request[b].line = range_line[b];
      end else begin
        request[b].line = (LINE_ADDR_W'(way_set[b]) << BANK_BITS) | LINE_ADDR_W'(BANK);
      end
    end

    assign valid[b] = range_active[b] || way_active[b];
    assign req[b].valid = valid[b];
    assign req[b].req = request[b];
    assign push[b] = valid[b] && req[b].ready;
  end

  sbk_eng_track #(
      .NUM_BANKS(NUM_BANKS),
      .ENGINE   (ENG_MAINT)
  ) u_track (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .rsp  (rsp),
      .idle (idle)
  );

  assign ctl.maint_busy       = held || running;
  assign ctl.maint_done       = done;
  assign ctl.maint_done_event = done_event;

endmodule
