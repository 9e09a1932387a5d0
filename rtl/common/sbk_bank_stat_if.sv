// stage D outcome, wake levels and engine results, broadcast to every source of one bank
interface sbk_bank_stat_if;
  import sbk_pkg::*;

  sbk_dres_t    dres;
  sbk_wake_t    wake;
  sbk_eng_rsp_t eng;
  logic         init_done;

  modport bank(output dres, wake, eng, init_done);
  modport observer(input dres, wake, eng, init_done);

endinterface
