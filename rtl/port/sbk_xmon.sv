module sbk_xmon
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    sbk_xmon_if.xmon xmon[NUM_BANKS]
);

  localparam int unsigned ENTRIES = 16;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [S_ID_W-1:0]      id;
    logic [LINE_ADDR_W-1:0] line;
  } reservation_t;

  reservation_t [  ENTRIES-1:0]                  entry_q;
  reservation_t [  ENTRIES-1:0]                  entry_d;
  logic         [  ENTRIES-1:0][    ENTRIES-1:0] older;
  logic         [  ENTRIES-1:0][    ENTRIES-1:0] older_d;

  // requests at D of every bank
  logic         [NUM_BANKS-1:0]                  check;
  logic         [NUM_BANKS-1:0]                  write;
  logic         [NUM_BANKS-1:0]                  excl;
  logic         [NUM_BANKS-1:0][     PORT_W-1:0] port;
  logic         [NUM_BANKS-1:0][     S_ID_W-1:0] id;
  logic         [NUM_BANKS-1:0][LINE_ADDR_W-1:0] line;
  logic         [NUM_BANKS-1:0]                  commit;
  logic         [NUM_BANKS-1:0]                  hit;

  // lookups one cycle ahead, for the request at C or the one held at D
  logic         [NUM_BANKS-1:0]                  hold;
  logic         [NUM_BANKS-1:0][     PORT_W-1:0] c_port;
  logic         [NUM_BANKS-1:0][     S_ID_W-1:0] c_id;
  logic         [NUM_BANKS-1:0][LINE_ADDR_W-1:0] c_line;
  logic         [NUM_BANKS-1:0]                  hit_q;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign check[bank] = xmon[bank].valid;
    assign write[bank] = xmon[bank].write;
    assign excl[bank] = xmon[bank].excl;
    assign port[bank] = xmon[bank].port;
    assign id[bank] = xmon[bank].axi_id;
    assign line[bank] = xmon[bank].line;
    assign commit[bank] = xmon[bank].commit;
    assign hold[bank] = xmon[bank].hold;
    assign c_port[bank] = xmon[bank].c_port;
    assign c_id[bank] = xmon[bank].c_axi_id;
    assign c_line[bank] = xmon[bank].c_line;
    assign xmon[bank].hit = hit_q[bank];
  end

  // Every check sees the reservations as they stood at the start of the cycle, and the updates of
  // the cycle follow in bank index order. The commits reach the monitor late in the cycle, so all
  // that can be is worked out from the registered state first: the matches, and the replacement
  // order of the cycle (free entries by index, then reservations from least recently set). An
  // exclusive read renews its pair's entry, or takes the next entry of that order that holds no
  // pair with an exclusive read at D in the same cycle.
  // A bank that renews its own entry takes no new one, so entries kept and entries taken together
  // never pass NUM_BANKS, and the order is needed that far only.
  localparam int unsigned ORDER = NUM_BANKS;
  localparam int unsigned RANK_W = ENTRY_W + 1;

  logic [NUM_BANKS-1:0][  ENTRIES-1:0] pair;
  logic [NUM_BANKS-1:0][  ENTRIES-1:0] same_line;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] same_pair;
  logic [NUM_BANKS-1:0]                early_write;
  logic [NUM_BANKS-1:0]                early_reserve;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        pair[bank][entry] = entry_q[entry].valid && entry_q[entry].port == port[bank]
            && entry_q[entry].id == id[bank];
        same_line[bank][entry] = entry_q[entry].valid && entry_q[entry].line == line[bank];
      end
      hit[bank] = |(pair[bank] & same_line[bank]);
      early_write[bank] = check[bank] && write[bank] && (!excl[bank] || hit[bank]);
      early_reserve[bank] = check[bank] && !write[bank] && excl[bank];
      for (int other = 0; other < NUM_BANKS; other++) begin
        same_pair[bank][other] = port[bank] == port[other] && id[bank] == id[other];
      end
    end
  end

  // replacement order of the cycle
  logic [ENTRIES-1:0]              free_entry;
  logic [ENTRIES-1:0][ RANK_W-1:0] rank;
  logic [  ORDER-1:0][ENTRIES-1:0] order;

  // ranks as balanced bit counts rather than a chain of adds
  logic [ENTRIES-1:0][ENTRIES-1:0] ahead;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) free_entry[entry] = !entry_q[entry].valid;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if (free_entry[entry]) begin
          ahead[entry][other] = other < entry && free_entry[other];
        end else begin
          ahead[entry][other] = free_entry[other] || (other != entry && older[other][entry]);
        end
      end
      rank[entry] = RANK_W'($countones(ahead[entry]));
    end
    for (int position = 0; position < ORDER; position++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        order[position][entry] = rank[entry] == RANK_W'(position);
      end
    end
  end

  // late: what the commits decide
  logic [NUM_BANKS-1:0]              performed;
  logic [NUM_BANKS-1:0]              reserve;
  logic [  ENTRIES-1:0]              keep;
  logic [NUM_BANKS-1:0][ENTRIES-1:0] spare;
  logic [NUM_BANKS-1:0][ENTRIES-1:0] target;
  logic [NUM_BANKS-1:0][ENTRIES-1:0] clear;
  logic [NUM_BANKS-1:0]              allocates;
  logic [NUM_BANKS-1:0][ENTRIES-1:0] lower_same;
  logic [NUM_BANKS-1:0][ENTRIES-1:0] lower_other;
  logic [NUM_BANKS-1:0]              renew_lower;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] allocated_below;

  // the n-th entry of the order that is not kept
  function automatic logic [ENTRIES-1:0] nth_spare(input logic [ORDER-1:0][ENTRIES-1:0] list,
                                                   input logic [ENTRIES-1:0] kept,
                                                   input int unsigned n);
    logic        [ENTRIES-1:0] found;
    int unsigned               seen;
    found = '0;
    seen  = 0;
    for (int position = 0; position < ORDER; position++) begin
      if ((list[position] & kept) == '0) begin
        if (seen == n) found = list[position];
        seen++;
      end
    end
    return found;
  endfunction

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      performed[bank] = early_write[bank] && commit[bank];
      reserve[bank]   = early_reserve[bank] && commit[bank];
    end

    // Entries of pairs with an exclusive read at D are renewed, never taken by another pair. The
    // request at D decides this rather than its commit, which arrives too late for it.
    keep = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (early_reserve[bank]) keep = keep | pair[bank];
    end
    for (int taken = 0; taken < NUM_BANKS; taken++) spare[taken] = nth_spare(order, keep, taken);

    // banks in index order
    target = '0;
    allocates = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lower_same[bank] = '0;
      lower_other[bank] = '0;
      renew_lower[bank] = 1'b0;
      allocated_below[bank] = '0;
      for (int lower = 0; lower < bank; lower++) begin
        if (reserve[lower] && same_pair[lower][bank]) begin
          lower_same[bank]  = lower_same[bank] | target[lower];
          renew_lower[bank] = 1'b1;
        end
        if (reserve[lower] && !same_pair[lower][bank]) begin
          lower_other[bank] = lower_other[bank] | target[lower];
        end
        allocated_below[bank] = allocated_below[bank] + ENTRY_W'(allocates[lower]);
      end
      allocates[bank] = reserve[bank] && !renew_lower[bank] && pair[bank] == '0;
      if (renew_lower[bank]) target[bank] = lower_same[bank];
      else if (pair[bank] != '0) target[bank] = pair[bank];
      else target[bank] = spare[allocated_below[bank]];

      // a performed write ends every other reservation of its line, and its own if exclusive
      clear[bank] = '0;
      if (performed[bank]) begin
        clear[bank] = same_line[bank] & ~pair[bank] & ~lower_same[bank] & ~lower_other[bank];
        if (excl[bank]) begin
          clear[bank] = clear[bank] | (pair[bank] & ~lower_other[bank]) | lower_same[bank];
        end
      end
    end
  end

  always_comb begin
    entry_d = entry_q;
    older_d = older;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (clear[bank][entry]) entry_d[entry].valid = 1'b0;
        if (reserve[bank] && target[bank][entry]) begin
          entry_d[entry] = '{valid: 1'b1, port: port[bank], id: id[bank], line: line[bank]};
          for (int other = 0; other < ENTRIES; other++) begin
            if (other != entry) begin
              older_d[entry][other] = 1'b0;
              older_d[other][entry] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // an entry is never older than itself, so the diagonal is not stored
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_older_row
    for (genvar other = 0; other < ENTRIES; other++) begin : g_older
      if (other != entry) begin : g_stored
        logic older_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            older_q <= 1'b0;
          end else begin
            older_q <= older_d[entry][other];
          end
        end

        assign older[entry][other] = older_q;
      end else begin : g_self
        assign older[entry][other] = 1'b0;
      end
    end
  end

  // The bank takes the answer for its request at D from hit_q, so that the decision at D does not
  // wait for the monitor. The answer is looked up one cycle ahead, for the request at C or, while D
  // holds, for the one at D, and the updates of the cycle are applied to the matches as they are
  // applied to the entries. A clear drops the match, and an entry set in the cycle matches when the
  // request that sets it has the pair and line looked up.
  logic [NUM_BANKS-1:0][  ENTRIES-1:0] c_match;
  logic [NUM_BANKS-1:0][  ENTRIES-1:0] d_match;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] sets_c;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] sets_d;
  logic [NUM_BANKS-1:0][  ENTRIES-1:0] c_match_d;
  logic [NUM_BANKS-1:0][  ENTRIES-1:0] d_match_d;
  logic [NUM_BANKS-1:0]                hit_d;

  // early: matches of the registered entries and of the requests at D
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        c_match[bank][entry] = entry_q[entry].valid && entry_q[entry].port == c_port[bank]
            && entry_q[entry].id == c_id[bank] && entry_q[entry].line == c_line[bank];
      end
      d_match[bank] = pair[bank] & same_line[bank];
      for (int setter = 0; setter < NUM_BANKS; setter++) begin
        sets_c[bank][setter] = port[setter] == c_port[bank] && id[setter] == c_id[bank]
            && line[setter] == c_line[bank];
        sets_d[bank][setter] = same_pair[setter][bank] && line[setter] == line[bank];
      end
    end
  end

  // late: the updates of the cycle in bank index order, as for entry_d
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      c_match_d[bank] = c_match[bank];
      d_match_d[bank] = d_match[bank];
      for (int setter = 0; setter < NUM_BANKS; setter++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (clear[setter][entry]) begin
            c_match_d[bank][entry] = 1'b0;
            d_match_d[bank][entry] = 1'b0;
          end
          if (reserve[setter] && target[setter][entry]) begin
            c_match_d[bank][entry] = sets_c[bank][setter];
            d_match_d[bank][entry] = sets_d[bank][setter];
          end
        end
      end
      hit_d[bank] = hold[bank] ? |d_match_d[bank] : |c_match_d[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q <= '0;
    end else begin
      hit_q <= hit_d;
    end
  end

endmodule
