// events from a unit to the counters and the error log
interface sbk_evt_if;
  import sbk_pkg::*;

  sbk_perf_evt_t perf;
  sbk_err_evt_t  err;

  modport source(output perf, err);
  modport sink(input perf, err);

endinterface
