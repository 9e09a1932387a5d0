module sbk_cover_lock (
    input logic clk,
    input logic rst_n,

    input logic       start_walk,
    input logic [1:0] command,
    input logic       suspend_hit,
    input logic       finish_now,
    input logic       running,
    input logic       fail_seen
);

  localparam logic [1:0] CMD_PRELOAD = sbk_regs_pkg::REG_LOCK_CMD_CMD_PRELOAD;
  localparam logic [1:0] CMD_RELEASE = sbk_regs_pkg::REG_LOCK_CMD_CMD_RELEASE;
  localparam logic [1:0] CMD_SUSPEND = sbk_regs_pkg::REG_LOCK_CMD_CMD_SUSPEND;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  cp_preload :
  cover property (start_walk && command == CMD_PRELOAD);
  cp_release_command :
  cover property (start_walk && command == CMD_RELEASE);
  cp_suspend :
  cover property (suspend_hit);
  cp_suspend_idle :
  cover property (finish_now && command == CMD_SUSPEND && !running);
  cp_preload_failure_counted :
  cover property (fail_seen);

endmodule
