// stage D outcome and wake levels, broadcast to every source of one bank
interface sbk_bank_stat_if;
  import sbk_pkg::*;

  sbk_dres_t dres;
  sbk_wake_t wake;
  logic      init_done;

  modport bank(output dres, wake, init_done);
  modport observer(input dres, wake, init_done);

endinterface
