// commands and status between the register block and the lock, maintenance and scrub engines
interface sbk_engctl_if;
  import sbk_pkg::*;

  // lock engine: a command pulse for every LOCK_CMD write with CMD not 0
  logic                  lock_cmd_valid;
  logic [           1:0] lock_cmd;
  logic [    PART_W-1:0] lock_part;
  logic [    ADDR_W-1:0] lock_start;
  logic [    ADDR_W-1:0] lock_end;
  logic                  lock_busy;
  logic                  lock_done;
  logic                  lock_done_event;
  logic [APB_DATA_W-1:0] lock_fail_count;

  // maintenance engine: a command pulse for every MAINT_CMD write
  logic                  maint_cmd_valid;
  logic [           1:0] maint_op;
  logic [           1:0] maint_scope;
  logic [    PART_W-1:0] maint_part;
  logic [    BANK_W-1:0] maint_bank;
  logic [     SET_W-1:0] maint_set;
  logic [     WAY_W-1:0] maint_way;
  logic [    ADDR_W-1:0] maint_start;
  logic [    ADDR_W-1:0] maint_end;
  logic                  maint_busy;
  logic                  maint_done;
  logic                  maint_done_event;

  // patrol scrubber
  logic                  scrub_enable;
  logic [APB_DATA_W-1:0] scrub_interval;
  logic                  scrub_busy;

  modport regs(
      output lock_cmd_valid, lock_cmd, lock_part, lock_start, lock_end,
      input lock_busy, lock_done, lock_done_event, lock_fail_count,
      output maint_cmd_valid, maint_op, maint_scope, maint_part, maint_bank, maint_set, maint_way,
      output maint_start, maint_end,
      input maint_busy, maint_done, maint_done_event,
      output scrub_enable, scrub_interval,
      input scrub_busy
  );
  modport lock(
      input lock_cmd_valid, lock_cmd, lock_part, lock_start, lock_end,
      output lock_busy, lock_done, lock_done_event, lock_fail_count
  );
  modport maint(
      input maint_cmd_valid, maint_op, maint_scope, maint_part, maint_bank, maint_set, maint_way,
      input maint_start, maint_end,
      output maint_busy, maint_done, maint_done_event
  );
  modport scrub(input scrub_enable, scrub_interval, output scrub_busy);

endinterface
