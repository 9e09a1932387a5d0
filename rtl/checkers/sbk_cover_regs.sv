module sbk_cover_regs
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
#(
    parameter int unsigned NUM_EVT_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,

    input logic         [     APB_DATA_W-1:0] irq_set,
    input sbk_err_evt_t [NUM_EVT_SOURCES-1:0] err_event,
    input logic                               commit
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NUM_EVT_SOURCES-1:0] event_valid;

  always_comb begin
    for (int source = 0; source < NUM_EVT_SOURCES; source++) begin
      event_valid[source] = err_event[source].valid && err_event[source].etype != ERR_NONE;
    end
  end

  // interrupt causes
  cp_irq_ecc_corrected :
  cover property (irq_set[REG_IRQ_STATUS_ECC_CORR_LSB]);
  cp_irq_ecc_uncorrectable :
  cover property (irq_set[REG_IRQ_STATUS_ECC_UNCORR_LSB]);
  cp_irq_downstream_error :
  cover property (irq_set[REG_IRQ_STATUS_DN_ERR_LSB]);
  cp_irq_fatal :
  cover property (irq_set[REG_IRQ_STATUS_FATAL_LSB]);
  cp_irq_partition_error :
  cover property (irq_set[REG_IRQ_STATUS_PART_ERR_LSB]);
  cp_irq_epoch :
  cover property (irq_set[REG_IRQ_STATUS_EPOCH_LSB]);
  cp_irq_lock_done :
  cover property (irq_set[REG_IRQ_STATUS_LOCK_DONE_LSB]);
  cp_irq_maint_done :
  cover property (irq_set[REG_IRQ_STATUS_MAINT_DONE_LSB]);

  // error log
  cp_error_events_same_cycle :
  cover property ($countones(event_valid) > 1);
  cp_partition_error_logged :
  cover property (|event_valid && irq_set[REG_IRQ_STATUS_PART_ERR_LSB]);

  cp_mask_commit_software :
  cover property (commit);

endmodule
