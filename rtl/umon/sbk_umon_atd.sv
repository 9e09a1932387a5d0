module sbk_umon_atd
  import sbk_pkg::*;
  import sbk_umon_pkg::*;
#(
    parameter int unsigned BANK_INDEX        = 0,
    parameter int unsigned NUM_BANKS         = 4,
    parameter int unsigned SETS_PER_BANK     = 256,
    parameter int unsigned UMON_SAMPLED_SETS = 32,
    parameter int unsigned NUM_PARTITIONS    = 16
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  sbk_perf_evt_t                              perf,
    input  logic          [UMON_SLOTS-1:0]             bind_enable,
    input  logic          [UMON_SLOTS-1:0][PART_W-1:0] bind_part,
    output sbk_umon_evt_t                              evt,
    output logic                                       init_done
);

  // address split
  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned GLOBAL_SETS = NUM_BANKS * SETS_PER_BANK;
  localparam int unsigned SAMPLED_PER_BANK = UMON_SAMPLED_SETS / NUM_BANKS;
  localparam int unsigned INDEX_W = $clog2(SAMPLED_PER_BANK);
  localparam int unsigned TAG_LSB = BANK_BITS + SET_BITS;
  localparam int unsigned TAG_W = LINE_ADDR_W - TAG_LSB;

  // A block with fewer sets than the monitors sample has every set sampled, and the rows of set
  // indices at or above SETS_PER_BANK stay unused.
  localparam int unsigned SET_STEP =
      (GLOBAL_SETS > UMON_SAMPLED_SETS) ? GLOBAL_SETS / UMON_SAMPLED_SETS : 1;
  localparam int unsigned STEP_W = $clog2(SET_STEP);

  // directory rows, {slot, sampled set}
  localparam int unsigned ROWS = UMON_SLOTS * SAMPLED_PER_BANK;
  localparam int unsigned ROW_W = UMON_SLOT_W + INDEX_W;

  if (!(NUM_BANKS inside {1, 2, 4})) begin : g_bad_banks
    $error("sbk_umon_atd: NUM_BANKS must be 1, 2 or 4");
  end
  if (!(UMON_SAMPLED_SETS inside {16, 32, 64})) begin : g_bad_sampled
    $error("sbk_umon_atd: UMON_SAMPLED_SETS must be 16, 32 or 64");
  end
  if (BANK_INDEX >= NUM_BANKS) begin : g_bad_bank_index
    $error("sbk_umon_atd: BANK_INDEX must be below NUM_BANKS");
  end
  if (NUM_PARTITIONS > MAX_PARTS) begin : g_bad_partitions
    $error("sbk_umon_atd: NUM_PARTITIONS must be at most 16");
  end

  // one event in flight
  typedef struct packed {
    logic              valid;
    logic [ROW_W-1:0]  row;
    logic [PTAG_W-1:0] ptag;
  } event_t;

  // a written row kept for forwarding
  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    sbk_atd_row_t     data;
  } written_t;

  // valid bits and partial tags of a row, without the ranks
  typedef struct packed {
    logic [ATD_ENTRIES-1:0]             valid;
    logic [ATD_ENTRIES-1:0][PTAG_W-1:0] tag;
  } entries_t;

  // outcome of one update on the ranks of a row
  typedef struct packed {
    logic [ATD_ENTRIES-1:0]                 select;
    logic [UMON_INDEX_W-1:0]                index;
    logic [ATD_ENTRIES-1:0][ATD_RANK_W-1:0] rank;
  } touch_t;

  // A valid entry with the partial tag is touched and counted at its rank. Otherwise the entry of
  // the oldest rank takes the tag and the miss counter is incremented.
  function automatic touch_t touch(input logic [ATD_ENTRIES-1:0][ATD_RANK_W-1:0] rank,
                                   input logic [ATD_ENTRIES-1:0] match);
    touch_t                   result;
    logic                     hit;
    logic   [ ATD_RANK_W-1:0] hit_rank;
    logic   [ATD_ENTRIES-1:0] oldest;
    logic   [ ATD_RANK_W-1:0] touched_rank;
    hit      = match != '0;
    hit_rank = '0;
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      hit_rank |= rank[entry] & {ATD_RANK_W{match[entry]}};
      oldest[entry] = rank[entry] == ATD_RANK_W'(ATD_OLDEST);
    end
    result.select = hit ? match : oldest;
    result.index  = hit ? UMON_INDEX_W'(hit_rank) : UMON_INDEX_W'(UMON_MISS_INDEX);
    touched_rank  = hit ? hit_rank : ATD_RANK_W'(ATD_OLDEST);
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      if (result.select[entry]) begin
        result.rank[entry] = '0;
      end else if (rank[entry] < touched_rank) begin
        result.rank[entry] = rank[entry] + ATD_RANK_W'(1);
      end else begin
        result.rank[entry] = rank[entry];
      end
    end
    return result;
  endfunction

  // take
  logic                            counted;
  logic         [    SET_BITS-1:0] set_index;
  logic         [       TAG_W-1:0] tag;
  logic         [      PTAG_W-1:0] ptag;
  logic         [  UMON_SLOTS-1:0] bound;
  logic         [ UMON_SLOT_W-1:0] slot;
  logic                            sampled;
  event_t                          taken;

  // read
  event_t                          read_q;
  logic                            read_enable;
  sbk_atd_row_t                    ram_data;

  // ram output
  event_t                          ram_q;
  logic                            ram_from_write;
  logic                            ram_from_history1;
  logic                            ram_from_history2;

  // compare
  event_t                          cmp_q;
  sbk_atd_row_t                    cmp_ram_q;
  logic                            cmp_from_write_q;
  logic                            cmp_from_history1_q;
  logic                            cmp_from_history2_q;
  sbk_atd_row_t                    cmp_base;
  logic         [ ATD_ENTRIES-1:0] cmp_match;
  logic                            cmp_chained;
  logic                            cmp_same_ptag;

  // update
  event_t                          upd_q;
  sbk_atd_row_t                    upd_base_q;
  logic         [ ATD_ENTRIES-1:0] upd_match_q;
  logic                            upd_chained_q;
  logic                            upd_same_ptag_q;
  entries_t                        upd_base;
  logic         [ ATD_ENTRIES-1:0] upd_chained_match;
  touch_t                          upd_own_touch;
  touch_t                          upd_chained_touch;
  touch_t                          upd_touch;
  sbk_atd_row_t                    upd_row;

  // write and forwarding history
  written_t                        write_q;
  logic                            write_enable_q;
  logic         [ ATD_ENTRIES-1:0] write_select_q;
  logic         [UMON_INDEX_W-1:0] write_index_q;
  written_t                        history1_q;
  sbk_atd_row_t                    history2_data_q;

  // reset sweep
  logic                            sweep_q;
  logic         [       ROW_W-1:0] sweep_row_q;
  logic                            done;

  // take
  assign counted   = perf.hit || perf.miss;
  assign set_index = perf.req_line[BANK_BITS+:SET_BITS];
  assign tag       = perf.req_line[LINE_ADDR_W-1:TAG_LSB];
  assign ptag      = tag[PTAG_W-1:0] ^ PTAG_W'(tag[TAG_W-1:PTAG_W]);

  if (STEP_W > 0) begin : g_step
    assign sampled = set_index[STEP_W-1:0] == '0;
  end else begin : g_every_set
    assign sampled = 1'b1;
  end

  // Only the lowest enabled slot bound to the partition is updated.
  always_comb begin
    for (int s = 0; s < UMON_SLOTS; s++) begin
      bound[s] = bind_enable[s] && 32'(bind_part[s]) < NUM_PARTITIONS &&
          bind_part[s] == perf.req_part;
    end
  end

  always_comb begin
    slot = '0;
    for (int s = UMON_SLOTS - 1; s >= 0; s--) begin
      if (bound[s]) slot = UMON_SLOT_W'(s);
    end
  end

  always_comb begin
    taken.valid = done && counted && sampled && bound != '0;
    taken.row   = {slot, INDEX_W'(set_index >> STEP_W)};
    taken.ptag  = ptag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q.valid <= 1'b0;
    end else begin
      read_q.valid <= taken.valid;
    end
    read_q.row  <= taken.row;
    read_q.ptag <= taken.ptag;
  end

  // read
  // A read meeting the write of its own row would leave the row unknown in the macro, so it is
  // dropped. The event then takes that row from the second history register at compare.
  assign read_enable = read_q.valid && !(write_q.valid && write_q.row == read_q.row);

  sbk_sram_2p #(
      .DEPTH(ROWS),
      .WIDTH(ATD_ROW_W)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (write_enable_q),
      .write_addr(write_q.row),
      .write_data(write_q.data),
      .read_en   (read_enable),
      .read_addr (read_q.row),
      .read_data (ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_q.valid <= 1'b0;
    end else begin
      ram_q.valid <= read_q.valid;
    end
    ram_q.row  <= read_q.row;
    ram_q.ptag <= read_q.ptag;
  end

  // ram output
  // Rows written after the read was issued are taken from the write register and the two
  // history registers, newest first. The row one event ahead is taken later, at update.
  assign ram_from_write    = upd_q.valid && upd_q.row == ram_q.row;
  assign ram_from_history1 = write_q.valid && write_q.row == ram_q.row;
  assign ram_from_history2 = history1_q.valid && history1_q.row == ram_q.row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_q.valid <= 1'b0;
    end else begin
      cmp_q.valid <= ram_q.valid;
    end
    cmp_q.row           <= ram_q.row;
    cmp_q.ptag          <= ram_q.ptag;
    cmp_ram_q           <= ram_data;
    cmp_from_write_q    <= ram_from_write;
    cmp_from_history1_q <= ram_from_history1;
    cmp_from_history2_q <= ram_from_history2;
  end

  // compare
  always_comb begin
    if (cmp_from_write_q) begin
      cmp_base = write_q.data;
    end else if (cmp_from_history1_q) begin
      cmp_base = history1_q.data;
    end else if (cmp_from_history2_q) begin
      cmp_base = history2_data_q;
    end else begin
      cmp_base = cmp_ram_q;
    end
  end

  always_comb begin
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      cmp_match[entry] = cmp_base.valid[entry] && cmp_base.tag[entry] == cmp_q.ptag;
    end
  end

  assign cmp_chained   = upd_q.valid && upd_q.row == cmp_q.row;
  assign cmp_same_ptag = upd_q.ptag == cmp_q.ptag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_q.valid <= 1'b0;
    end else begin
      upd_q.valid <= cmp_q.valid;
    end
    upd_q.row       <= cmp_q.row;
    upd_q.ptag      <= cmp_q.ptag;
    upd_base_q      <= cmp_base;
    upd_match_q     <= cmp_match;
    upd_chained_q   <= cmp_chained;
    upd_same_ptag_q <= cmp_same_ptag;
  end

  // update
  // Back to back on one row, the event ahead sits in the write register. Its row is the base, and
  // its touched entry now holds its own partial tag, so the match is corrected for that entry.
  // Both outcomes are formed at once and the chained flag picks one at the end, so that its fan-out
  // is not in series with the rank update that closes the loop through this stage.
  assign upd_base.valid = upd_chained_q ? write_q.data.valid : upd_base_q.valid;
  assign upd_base.tag   = upd_chained_q ? write_q.data.tag : upd_base_q.tag;

  always_comb begin
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      upd_chained_match[entry] = write_select_q[entry] ? upd_same_ptag_q : upd_match_q[entry];
    end
  end

  assign upd_own_touch     = touch(upd_base_q.rank, upd_match_q);
  assign upd_chained_touch = touch(write_q.data.rank, upd_chained_match);
  assign upd_touch         = upd_chained_q ? upd_chained_touch : upd_own_touch;

  always_comb begin
    for (int entry = 0; entry < ATD_ENTRIES; entry++) begin
      upd_row.valid[entry] = upd_base.valid[entry] || upd_touch.select[entry];
      upd_row.tag[entry]   = upd_touch.select[entry] ? upd_q.ptag : upd_base.tag[entry];
    end
    upd_row.rank = upd_touch.rank;
  end

  // write, with the reset sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q.valid  <= 1'b0;
      write_enable_q <= 1'b0;
    end else begin
      write_q.valid  <= upd_q.valid;
      write_enable_q <= upd_q.valid || sweep_q;
    end
    if (sweep_q) begin
      write_q.row  <= sweep_row_q;
      write_q.data <= atd_reset_row();
    end else begin
      write_q.row  <= upd_q.row;
      write_q.data <= upd_row;
    end
    write_select_q <= upd_touch.select;
    write_index_q  <= upd_touch.index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history1_q.valid <= 1'b0;
    end else begin
      history1_q.valid <= write_q.valid;
    end
    history1_q.row  <= write_q.row;
    history1_q.data <= write_q.data;
    history2_data_q <= history1_q.data;
  end

  always_comb begin
    evt.valid = write_q.valid;
    evt.slot  = write_q.row[ROW_W-1-:UMON_SLOT_W];
    evt.index = write_index_q;
  end

  // reset sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + ROW_W'(1);
      if (sweep_row_q == ROW_W'(ROWS - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // The last sweep write leaves the write register in the first cycle of done, and the first
  // event can read its row only one cycle later.
  assign done = !sweep_q;
  assign init_done = done;

  logic unused_perf;
  assign unused_perf = ^{perf.occ_inc, perf.occ_inc_part, perf.occ_dec, perf.occ_dec_part,
                         perf.writeback, perf.writeback_part, perf.pf_issued, perf.pf_useful,
                         perf.pf_part};

  if (BANK_BITS > 0) begin : g_bank_bits
    logic unused_bank_bits;
    assign unused_bank_bits = ^perf.req_line[BANK_BITS-1:0];
  end

endmodule
