module sbk_cover_dnm
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // write-back captured against the poison table
    input logic                      line_valid,
    input logic [WORDS_PER_LINE-1:0] line_poison,
    input logic [POISON_ENTRIES-1:0] wb_match,
    input logic [WORDS_PER_LINE-1:0] wb_mask,
    input logic [POISON_ENTRIES-1:0] poison_valid,

    // fill read taken
    input logic                      ar_take,
    input logic [POISON_ENTRIES-1:0] fill_match,

    // errors
    input logic         fill_error,
    /* verilator lint_off UNUSEDSIGNAL */
    input sbk_err_evt_t err_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic table_full;

  assign table_full = &poison_valid;

  cp_poison_entry_made :
  cover property (line_valid && wb_match == '0 && line_poison != '0 && !table_full);
  cp_poison_entry_updated :
  cover property (line_valid && wb_match != '0 && wb_mask != '0);
  cp_poison_entry_cleared :
  cover property (line_valid && wb_match != '0 && wb_mask == '0);
  cp_poison_fill_match :
  cover property (ar_take && fill_match != '0);
  cp_poison_full :
  cover property (line_valid && wb_match == '0 && line_poison != '0 && table_full);
  cp_poison_full_event :
  cover property (err_event.valid && err_event.etype == ERR_POISON_FULL);
  cp_fill_error :
  cover property (fill_error);

  dr8_poisoned_refill :
  cover property (ar_take && fill_match != '0);

endmodule
