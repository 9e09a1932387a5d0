// monitor and allocation settings from the register block, counters to the allocation engine,
// and status back
interface sbk_umon_if;
  import sbk_pkg::*;

  // slot bindings; bind_write clears that slot's counters
  logic [UMON_SLOTS-1:0]                                    bind_enable;
  logic [UMON_SLOTS-1:0][PART_W-1:0]                        bind_part;
  logic [UMON_SLOTS-1:0]                                    bind_write;

  // epoch and allocation settings
  logic [APB_DATA_W-1:0]                                    epoch_len;
  logic                                                     auto_alloc;
  logic [MAX_WAYS-1:0]                                      pool;
  logic [MAX_WAYS-1:0]                                      pin;
  logic [MAX_PARTS-1:0][WAY_W:0]                            min_ways;
  logic [MAX_PARTS-1:0]                                     part_auto;

  // counter read for the register block
  logic [UMON_SLOT_W-1:0]                                   read_slot;
  logic [UMON_INDEX_W-1:0]                                  read_index;
  logic [UMON_CNT_W-1:0]                                    read_data;

  // counters before the halving, valid in the cycle of epoch_end
  logic                                                     epoch_end;
  logic [UMON_SLOTS-1:0][UMON_COUNTERS-1:0][UMON_CNT_W-1:0] count;

  // allocation status; epoch_irq sets IRQ_STATUS.EPOCH
  logic                                                     alloc_busy;
  logic                                                     alloc_err;
  logic                                                     epoch_irq;

  modport regs(
      output bind_enable, bind_part, bind_write, epoch_len, auto_alloc, pool, pin, min_ways,
      output part_auto, read_slot, read_index,
      input read_data, alloc_busy, alloc_err, epoch_irq
  );
  modport counters(
      input bind_enable, bind_part, bind_write, epoch_len, read_slot, read_index,
      output read_data, epoch_end, count
  );
  modport alloc(
      input bind_enable, bind_part, auto_alloc, pool, pin, min_ways, part_auto, epoch_end, count,
      output alloc_busy, alloc_err, epoch_irq
  );

endinterface
