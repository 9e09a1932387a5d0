module sbk_tag_array_sva
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned SETS_PER_BANK = 256,
    parameter int unsigned NUM_WAYS      = 16
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // tag RAM write port
    input logic                      ram_write,
    input logic       [   SET_W-1:0] ram_set,
    input logic       [NUM_WAYS-1:0] ram_ways,
    input tag_entry_t [NUM_WAYS-1:0] ram_row,

    // decision at D
    input logic                                     tag_write,
    input logic       [      NUM_WAYS-1:0]          write_ways,
    input logic       [      NUM_WAYS-1:0]          install_ways,
    input tag_entry_t [      NUM_WAYS-1:0]          write_row,
    input logic       [        PART_W-1:0]          part,
    input logic       [     MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask
);

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);

  typedef tag_entry_t [NUM_WAYS-1:0] row_t;

  function automatic logic unique_lines(input row_t row);
    logic result;
    result = 1'b1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int other = way + 1; other < NUM_WAYS; other++) begin
        if (row[way].valid && row[other].valid && row[way].tag == row[other].tag) result = 1'b0;
      end
    end
    return result;
  endfunction

  // copy of the array as the RAM is written
  row_t                      shadow  [SETS_PER_BANK];
  row_t                      current;
  row_t                      written;
  logic [SET_BITS-1:0]       set;

  assign set     = ram_set[SET_BITS-1:0];
  assign current = shadow[set];

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      written[way] = ram_ways[way] ? ram_row[way] : current[way];
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) shadow[set] <= written;
  end

  // installs decided last cycle, against the row they overwrite
  logic                check_install;
  logic [NUM_WAYS-1:0] install_q;
  logic [NUM_WAYS-1:0] mask_q;
  row_t                row_q;
  logic [NUM_WAYS-1:0] evicted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_install <= 1'b0;
    end else begin
      check_install <= tag_write && |(install_ways & write_ways);
    end
    install_q <= install_ways & write_ways;
    mask_q    <= cfg_mask[part][NUM_WAYS-1:0];
    row_q     <= write_row;
  end

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      evicted[way] = install_q[way] && current[way].valid && current[way].tag != row_q[way].tag;
    end
  end

  // Rows are checked as the RAM writes them, which after the reset sweep covers every set.
  one_way_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) init_done && ram_write |-> unique_lines(written))
  else $error("sbk_tag_array: set %0d holds one line in two ways", set);

  install_written :
  assert property (@(posedge clk) disable iff (!rst_n) check_install |-> ram_write);

  no_locked_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_done && check_install |-> (evicted & lock_ways(current)) == '0)
  else $error("sbk_tag_array: an install in set %0d evicted a locked line", set);

  no_victim_outside_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   init_done && check_install |-> (evicted & ~mask_q) == '0)
  else $error("sbk_tag_array: an install in set %0d evicted a line outside the mask", set);

  function automatic logic [NUM_WAYS-1:0] lock_ways(input row_t row);
    logic [NUM_WAYS-1:0] locked;
    for (int way = 0; way < NUM_WAYS; way++) locked[way] = row[way].valid && row[way].lock;
    return locked;
  endfunction

endmodule
