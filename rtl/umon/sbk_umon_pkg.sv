package sbk_umon_pkg;
  import sbk_pkg::*;

  // directory row: 16 entries of partial tag, valid and true-LRU rank
  localparam int unsigned ATD_ENTRIES = 16;
  localparam int unsigned ATD_RANK_W = 4;
  localparam int unsigned ATD_OLDEST = ATD_ENTRIES - 1;

  typedef struct packed {
    logic [ATD_ENTRIES-1:0]                 valid;
    logic [ATD_ENTRIES-1:0][PTAG_W-1:0]     tag;
    logic [ATD_ENTRIES-1:0][ATD_RANK_W-1:0] rank;
  } sbk_atd_row_t;

  localparam int unsigned ATD_ROW_W = $bits(sbk_atd_row_t);

  // written by the reset sweep: every entry invalid, entry i at rank i
  function automatic sbk_atd_row_t atd_reset_row();
    sbk_atd_row_t row;
    row.valid = '0;
    row.tag   = '0;
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      row.rank[entry] = ATD_RANK_W'(entry);
    end
    return row;
  endfunction

endpackage
