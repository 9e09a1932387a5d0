module sbk_bank_pipe
  import sbk_pkg::*;
  import sbk_ecc_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned NUM_BANKS      = 4,
    parameter int unsigned NUM_WAYS       = 16,
    parameter int unsigned SETS_PER_BANK  = 256,
    parameter int unsigned MSHRS_PER_BANK = 16
) (
    input logic clk,
    input logic rst_n,

    // arbiter winner into A
    input  logic                 req_valid,
    input  logic     [SRC_W-1:0] req_src,
    input  sbk_req_t             req_req,
    output logic                 req_ready,

    // reset sweep
    input logic             sweep_valid,
    input logic [SET_W-1:0] sweep_set,
    input logic             init_done,

    // miss entries seen by the lookup at C
    input logic [MSHRS_PER_BANK-1:0][LINE_ADDR_W-1:0] mshr_line,
    input logic [MSHRS_PER_BANK-1:0]                  mshr_visible,

    // active way masks, for the victim chosen ahead of D
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] cfg_mask,

    // write buffer read at C
    output logic [    PORT_W-1:0] wbuf_port,
    output logic [   WSLOT_W-1:0] wbuf_slot,
    input  logic [    LINE_W-1:0] wbuf_data,
    input  logic [LINE_BYTES-1:0] wbuf_strb,

    // request at C, looked up in the exclusive monitor one cycle ahead of D
    output logic [     PORT_W-1:0] c_port,
    output logic [     S_ID_W-1:0] c_axi_id,
    output logic [LINE_ADDR_W-1:0] c_line,

    // request at C, for the prefetch terms formed there
    output logic       c_valid,
    output stage_req_t c_req,

    // stage D contents
    output logic                                        d_valid,
    output stage_req_t                                  d_req,
    output tag_entry_t [      NUM_WAYS-1:0]             d_row,
    output logic       [      NUM_WAYS-1:0][RANK_W-1:0] d_ranks,
    output logic       [      NUM_WAYS-1:0]             d_flags,
    output logic       [      NUM_WAYS-1:0]             d_hit,
    output logic       [      NUM_WAYS-1:0]             d_bad,
    output logic       [      NUM_WAYS-1:0]             d_corr,
    output logic       [MSHRS_PER_BANK-1:0]             d_match,
    output logic       [        LINE_W-1:0]             d_wdata,
    output logic       [    LINE_BYTES-1:0]             d_wstrb,
    output logic       [         WAY_W-1:0]             d_way,
    output logic       [         WAY_W-1:0]             d_alt_way,
    output logic       [         SET_W-1:0]             prev_d_set,
    output logic       [      NUM_WAYS-1:0]             d_mask,
    output logic                                        d_bypass,
    output logic                                        d_respec,
    output logic                                        d_respec_queued,
    output logic                                        d_mask_moved,
    // D holds a request that may hold, which a prefetch never does
    output logic                                        d_holdable,

    // decisions at D
    input logic                                     hold_d,
    input logic                                     hold_base,
    input logic       [NUM_SOURCES-1:0]             kill,
    input logic                                     tag_write,
    input logic       [   NUM_WAYS-1:0]             tag_write_ways,
    input logic       [   NUM_WAYS-1:0]             tag_write_install,
    input tag_entry_t [   NUM_WAYS-1:0]             tag_write_row,
    input logic                                     lru_write,
    input logic       [   NUM_WAYS-1:0][RANK_W-1:0] lru_write_ranks,
    input logic       [   NUM_WAYS-1:0]             lru_write_flags,
    input logic                                     alloc,
    input logic       [     MSHR_W-1:0]             alloc_idx,

    output logic hold_c
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned TAG_W = LINE_ADDR_W - BANK_BITS - SET_BITS;
  localparam int unsigned ENTRY_W = TAG_W + ENTRY_FLAGS_W;
  localparam int unsigned CODE_W = ENTRY_W + TAG_CHECK_W;
  localparam int unsigned TAG_ROW_W = NUM_WAYS * CODE_W;
  localparam int unsigned RANKS_W = NUM_WAYS * RANK_W;
  localparam int unsigned LRU_ROW_W = RANKS_W + NUM_WAYS;

  typedef tag_entry_t [NUM_WAYS-1:0] row_t;
  typedef logic [NUM_WAYS-1:0][TAG_CHECK_W-1:0] check_row_t;
  typedef logic [NUM_WAYS-1:0][RANK_W-1:0] ranks_t;
  typedef logic [NUM_WAYS-1:0] flags_t;

  function automatic logic [ENTRY_W-1:0] pack_entry(input tag_entry_t entry);
    return {entry.owner, entry.lock, entry.dirty, entry.valid, entry.tag[TAG_W-1:0]};
  endfunction

  function automatic tag_entry_t unpack_entry(input logic [ENTRY_W-1:0] bits);
    tag_entry_t entry;
    entry.tag   = TAG_MAX_W'(bits[TAG_W-1:0]);
    entry.valid = bits[TAG_W];
    entry.dirty = bits[TAG_W+1];
    entry.lock  = bits[TAG_W+2];
    entry.owner = bits[TAG_W+3+:PART_W];
    return entry;
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return line_set(line, BANK_BITS, SET_BITS);
  endfunction

  // stage registers
  logic                      t_valid_q;
  logic                      t_first_q;
  stage_req_t                t_req_q;
  logic                      skid_clean_q;
  logic                      skid_err_q;
  row_t                      skid_row_q;
  check_row_t                skid_check_q;
  ranks_t                    skid_ranks_q;
  flags_t                    skid_flags_q;

  logic                      c_valid_q;
  stage_req_t                c_req_q;
  logic                      c_clean_q;
  logic                      c_err_q;
  row_t                      c_row_q;
  check_row_t                c_check_q;
  ranks_t                    c_ranks_q;
  flags_t                    c_flags_q;
  logic       [NUM_WAYS-1:0] c_bad_q;
  logic       [NUM_WAYS-1:0] c_corr_q;

  logic                      d_valid_q;
  stage_req_t                d_req_q;

  // RAM write registers, the set being that of D for both writes
  logic       [   SET_W-1:0] write_set_q;
  logic                      tag_write_q;
  logic       [NUM_WAYS-1:0] tag_write_ways_q;
  row_t                      tag_write_row_q;
  logic                      lru_write_q;
  ranks_t                    lru_write_ranks_q;
  flags_t                    lru_write_flags_q;
  logic                      lru_prev_q;
  logic       [   SET_W-1:0] lru_prev_set_q;
  ranks_t                    lru_prev_ranks_q;
  flags_t                    lru_prev_flags_q;

  logic                      a_fire;
  logic       [   SET_W-1:0] a_set;
  logic       [   SET_W-1:0] t_set;
  logic       [   SET_W-1:0] c_set;
  logic       [   SET_W-1:0] d_set;
  logic                      c_fix;

  assign a_fire    = req_valid && req_ready;
  assign a_set     = set_of(req_req.line);
  assign t_set     = set_of(t_req_q.req.line);
  assign c_set     = set_of(c_req_q.req.line);
  assign d_set     = set_of(d_req_q.req.line);

  // The ready is hold_c taken apart, with the mask change of D last, because the masks arrive
  // late and the other terms come from registers.
  assign hold_c    = hold_d || c_fix;
  assign req_ready = init_done && !tag_write_q && !c_fix && !hold_base && !d_mask_moved;

  // tag RAM: sweep, then the write decided at D last cycle, then the read at A
  // The read does not wait for the hold of C, which comes late. A row read while C holds is
  // never used, because T then keeps its own copy.
  logic [TAG_ROW_W-1:0] tag_ram_wdata;
  logic [TAG_ROW_W-1:0] tag_ram_mask;
  logic [TAG_ROW_W-1:0] tag_ram_rdata;
  logic                 tag_ram_req;
  logic                 tag_ram_write;
  logic [    SET_W-1:0] tag_ram_addr;
  row_t                 tag_ram_write_row;
  logic [ NUM_WAYS-1:0] tag_ram_write_ways;

  assign tag_ram_write      = sweep_valid || tag_write_q;
  assign tag_ram_req        = tag_ram_write || req_valid;
  assign tag_ram_addr       = sweep_valid ? sweep_set : tag_write_q ? write_set_q : a_set;
  assign prev_d_set         = write_set_q;
  assign tag_ram_write_row  = sweep_valid ? '0 : tag_write_row_q;
  assign tag_ram_write_ways = sweep_valid ? '1 : tag_write_ways_q;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_tag_encode
    logic [    ENTRY_W-1:0] bits;
    logic [TAG_CHECK_W-1:0] check;

    assign bits = pack_entry(tag_ram_write_row[way]);

    sbk_secded_tag_enc #(
        .TAG_ENTRY_W(ENTRY_W)
    ) u_enc (
        .data (bits),
        .check(check)
    );

    assign tag_ram_wdata[way*CODE_W+:CODE_W] = {check, bits};
    assign tag_ram_mask[way*CODE_W+:CODE_W]  = {CODE_W{tag_ram_write_ways[way]}};
  end

  // set bits above the build's sets are zero
  if (SET_BITS < SET_W) begin : g_short_sets
    logic unused_set_bits;
    assign unused_set_bits = ^tag_ram_addr[SET_W-1:SET_BITS];
  end

  sbk_sram_1p #(
      .DEPTH(SETS_PER_BANK),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (tag_ram_req),
      .write     (tag_ram_write),
      .addr      (tag_ram_addr[SET_BITS-1:0]),
      .write_data(tag_ram_wdata),
      .write_mask(tag_ram_mask),
      .read_data (tag_ram_rdata)
  );

  // LRU RAM: read at A, write one cycle after D. The row holds the ranks and, above them, the
  // prefetched flag of every way.
  logic   [LRU_ROW_W-1:0] lru_ram_wdata;
  logic   [LRU_ROW_W-1:0] lru_ram_rdata;
  ranks_t                 identity_ranks;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      identity_ranks[way] = RANK_W'(way);
    end
  end

  assign lru_ram_wdata = sweep_valid ? {flags_t'('0), identity_ranks}
                                     : {lru_write_flags_q, lru_write_ranks_q};

  // The macro corrupts a row that is read and written in one cycle, so that read is skipped and
  // the row comes from the write register instead.
  logic lru_ram_read;

  assign lru_ram_read = req_valid && !(lru_write_q && write_set_q == a_set);

  sbk_sram_2p #(
      .DEPTH(SETS_PER_BANK),
      .WIDTH(LRU_ROW_W)
  ) u_lru_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (sweep_valid || lru_write_q),
      .write_addr(sweep_valid ? sweep_set[SET_BITS-1:0] : write_set_q[SET_BITS-1:0]),
      .write_data(lru_ram_wdata),
      .read_en   (lru_ram_read),
      .read_addr (a_set[SET_BITS-1:0]),
      .read_data (lru_ram_rdata)
  );

  // Rows in flight never go stale: the row read at A is patched with every write to its set
  // that executes or is decided before it reaches D. The LRU RAM may write the row it reads
  // in the same cycle, so its previous write is applied as well.
  row_t       ram_row;
  check_row_t ram_check;
  ranks_t     ram_ranks;
  flags_t     ram_flags;
  logic       ram_tag_patched;
  row_t       t_row;
  check_row_t t_check;
  ranks_t     t_ranks;
  flags_t     t_flags;
  logic       t_clean;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      ram_row[way]   = unpack_entry(tag_ram_rdata[way*CODE_W+:ENTRY_W]);
      ram_check[way] = tag_ram_rdata[way*CODE_W+ENTRY_W+:TAG_CHECK_W];
    end
  end

  assign ram_tag_patched = tag_write_q && write_set_q == t_set;

  always_comb begin
    ram_ranks = lru_ram_rdata[RANKS_W-1:0];
    ram_flags = lru_ram_rdata[LRU_ROW_W-1:RANKS_W];
    if (lru_prev_q && lru_prev_set_q == t_set) begin
      ram_ranks = lru_prev_ranks_q;
      ram_flags = lru_prev_flags_q;
    end
    if (lru_write_q && write_set_q == t_set) begin
      ram_ranks = lru_write_ranks_q;
      ram_flags = lru_write_flags_q;
    end
  end

  assign t_row   = !t_first_q ? skid_row_q : ram_tag_patched ? tag_write_row_q : ram_row;
  assign t_check = t_first_q ? ram_check : skid_check_q;
  assign t_ranks = t_first_q ? ram_ranks : skid_ranks_q;
  assign t_flags = t_first_q ? ram_flags : skid_flags_q;
  assign t_clean = t_first_q ? ram_tag_patched : skid_clean_q;

  // Tag errors are detected at T, on the row as read, so that the hold of C for a correction
  // comes from a register. A row patched by a write is clean and never needs the flag.
  logic [NUM_WAYS-1:0] ram_err;
  logic                t_err;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_tag_detect
    logic [TAG_CHECK_W-1:0] check;

    sbk_secded_tag_enc #(
        .TAG_ENTRY_W(ENTRY_W)
    ) u_enc (
        .data (tag_ram_rdata[way*CODE_W+:ENTRY_W]),
        .check(check)
    );

    assign ram_err[way] = check != tag_ram_rdata[way*CODE_W+ENTRY_W+:TAG_CHECK_W];
  end

  assign t_err = t_first_q ? |ram_err : skid_err_q;

  // writes decided at D this cycle
  logic dec_tag_t;
  logic dec_tag_c;
  logic dec_lru_t;
  logic dec_lru_c;

  assign dec_tag_t = tag_write && d_set == t_set;
  assign dec_tag_c = tag_write && d_set == c_set;
  assign dec_lru_t = lru_write && d_set == t_set;
  assign dec_lru_c = lru_write && d_set == c_set;

  // syndromes of the row at C, computed beside the raw compare
  row_t                 c_fixed_row;
  logic [ NUM_WAYS-1:0] c_single;
  logic [ NUM_WAYS-1:0] c_double;
  logic [ NUM_WAYS-1:0] c_tag_equal;
  logic [ NUM_WAYS-1:0] c_hit;
  logic [TAG_MAX_W-1:0] c_tag;

  assign c_tag = line_tag(c_req_q.req.line, BANK_BITS, SET_BITS);

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_tag_check
    logic [    ENTRY_W-1:0] corrected;
    // the error flags carry all that the syndrome says
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TAG_CHECK_W-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    sbk_secded_tag_dec #(
        .TAG_ENTRY_W(ENTRY_W)
    ) u_dec (
        .data          (pack_entry(c_row_q[way])),
        .check         (c_check_q[way]),
        .data_corrected(corrected),
        .syndrome      (syndrome),
        .single_error  (c_single[way]),
        .double_error  (c_double[way])
    );

    assign c_fixed_row[way] = unpack_entry(corrected);
    assign c_tag_equal[way] = c_row_q[way].tag == c_tag;
    assign c_hit[way]       = c_row_q[way].valid && c_tag_equal[way] && !c_bad_q[way];
  end

  // A row with a tag error holds C for one cycle and goes on corrected.
  assign c_fix = c_valid_q && !c_clean_q && c_err_q;

  // miss entry lookup
  logic [MSHRS_PER_BANK-1:0] c_match;
  logic [MSHRS_PER_BANK-1:0] alloc_match;

  always_comb begin
    for (int entry = 0; entry < MSHRS_PER_BANK; entry++) begin
      c_match[entry] = mshr_visible[entry] && mshr_line[entry] == c_req_q.req.line;
      alloc_match[entry] = alloc && alloc_idx == MSHR_W'(entry)
          && d_req_q.req.line == c_req_q.req.line;
    end
  end

  assign wbuf_port = c_req_q.req.port;
  assign wbuf_slot = c_req_q.req.wslot;

  assign c_port    = c_req_q.req.port;
  assign c_axi_id  = c_req_q.req.axi_id;
  assign c_line    = c_req_q.req.line;

  assign c_valid   = c_valid_q;
  assign c_req     = c_req_q;

  // stage A to T
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
      t_first_q <= 1'b0;
    end else if (hold_c) begin
      t_valid_q <= t_valid_q && !source_killed(kill, t_req_q.src);
      t_first_q <= 1'b0;
    end else begin
      t_valid_q <= a_fire && !source_killed(kill, req_src);
      t_first_q <= a_fire;
    end
  end

  // request records are reset so that no unknown value reaches another unit's ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_req_q <= '0;
    end else if (!hold_c && a_fire) begin
      t_req_q.src <= req_src;
      t_req_q.cls <= decode_class(req_src, req_req.op);
      t_req_q.req <= req_req;
    end
  end

  // T row kept while C holds
  always_ff @(posedge clk) begin
    if (hold_c) begin
      skid_row_q   <= dec_tag_t ? tag_write_row : t_row;
      skid_check_q <= t_check;
      skid_clean_q <= t_clean || dec_tag_t;
      skid_err_q   <= t_err;
      skid_ranks_q <= dec_lru_t ? lru_write_ranks : t_ranks;
      skid_flags_q <= dec_lru_t ? lru_write_flags : t_flags;
    end
  end

  // stage T to C
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (hold_c) begin
      c_valid_q <= c_valid_q && !source_killed(kill, c_req_q.src);
    end else begin
      c_valid_q <= t_valid_q && !source_killed(kill, t_req_q.src);
    end
  end

  always_ff @(posedge clk) begin
    if (hold_c) begin
      c_row_q   <= dec_tag_c ? tag_write_row : c_fix ? c_fixed_row : c_row_q;
      c_clean_q <= c_clean_q || c_fix || dec_tag_c;
      c_bad_q   <= dec_tag_c ? '0 : c_fix ? c_double : c_bad_q;
      c_corr_q  <= dec_tag_c ? '0 : c_fix ? c_single : c_corr_q;
      c_ranks_q <= dec_lru_c ? lru_write_ranks : c_ranks_q;
      c_flags_q <= dec_lru_c ? lru_write_flags : c_flags_q;
    end else begin
      c_row_q   <= dec_tag_t ? tag_write_row : t_row;
      c_check_q <= t_check;
      c_clean_q <= t_clean || dec_tag_t;
      c_err_q   <= t_err;
      c_bad_q   <= '0;
      c_corr_q  <= '0;
      c_ranks_q <= dec_lru_t ? lru_write_ranks : t_ranks;
      c_flags_q <= dec_lru_t ? lru_write_flags : t_flags;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_req_q <= '0;
    end else if (!hold_c) begin
      c_req_q <= t_req_q;
    end
  end

  // The data RAM way of the request entering D is chosen here, so that the RAM address comes
  // from registers: the hit way, the victim or the way named by the request. A request behind
  // the fill pass of its own line takes the way that pass installs. A tag or LRU write decided
  // for the set of a fill pass or preload on its way into D, or a change of the mask under a
  // fill pass, can change the victim; D then holds one cycle and the victim is chosen again
  // from the D row. A request behind a preload of its own line does the same, because a
  // relocation moves the line to another way.
  logic                      respec_q;
  logic                      d_reselect_q;
  logic       [NUM_WAYS-1:0] d_mask_q;
  logic       [NUM_WAYS-1:0] c_mask_now;
  logic       [NUM_WAYS-1:0] d_mask_now;
  logic                      respec_from_d;
  logic                      way_load;
  logic                      c_behind_fill;
  logic                      c_reway;
  req_class_e                way_cls;
  scope_e                    way_scope;
  logic       [   WAY_W-1:0] way_given;
  logic       [NUM_WAYS-1:0] way_hit;
  logic       [NUM_WAYS-1:0] way_valid;
  logic       [NUM_WAYS-1:0] way_lock;
  ranks_t                    way_ranks;
  logic       [NUM_WAYS-1:0] way_mask;
  logic                      way_bypass;
  logic       [   WAY_W-1:0] way_victim;
  logic       [   WAY_W-1:0] way_hit_index;
  logic       [   WAY_W-1:0] way_next;
  logic       [   WAY_W-1:0] way_line_next;
  // only the victim choice of the replacement unit is used here
  /* verilator lint_off UNUSEDSIGNAL */
  ranks_t                    way_touched;
  ranks_t                    way_demoted;
  ranks_t                    way_released;
  /* verilator lint_on UNUSEDSIGNAL */

  assign respec_from_d = d_reselect_q;
  assign way_load = !hold_c || respec_from_d;
  assign c_mask_now = cfg_mask[c_req_q.req.part][NUM_WAYS-1:0];
  assign d_mask_now = cfg_mask[d_req_q.req.part][NUM_WAYS-1:0];

  // A preload chooses its relocation way from the mask as well, so it chooses again too. Every
  // partition's mask is compared, and a one-hot register of the partition of a valid fill or
  // preload at D picks the result, so the masks pass the fewest gates on their way to the hold.
  logic [MAX_PARTS-1:0] part_mask_moved;
  logic [MAX_PARTS-1:0] d_watch_q;
  logic                 d_rechoose;

  always_comb begin
    for (int part = 0; part < MAX_PARTS; part++) begin
      part_mask_moved[part] = cfg_mask[part][NUM_WAYS-1:0] != d_mask_q;
    end
  end

  // loaded as d_valid_q is, so that it is zero whenever D is empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_watch_q <= '0;
    end else if (!hold_d) begin
      d_watch_q <= '0;
      if (c_valid_q && !hold_c && !source_killed(
              kill, c_req_q.src
          ) && c_req_q.cls inside {CLS_FILL, CLS_PRELOAD}) begin
        d_watch_q[c_req_q.req.part] <= 1'b1;
      end
    end
  end

  assign d_rechoose = |(part_mask_moved & d_watch_q);
  assign d_respec = d_valid_q && (respec_q || d_rechoose);
  assign d_respec_queued = d_valid_q && respec_q;
  assign d_mask_moved = d_rechoose;

  assign c_behind_fill  = d_valid_q && d_req_q.cls == CLS_FILL
      && d_req_q.req.line == c_req_q.req.line;
  assign c_reway = ((c_req_q.cls == CLS_FILL || c_req_q.cls == CLS_PRELOAD)
      && (dec_tag_c || dec_lru_c))
      || (dec_tag_c && d_req_q.cls == CLS_PRELOAD && d_req_q.req.line == c_req_q.req.line
          && c_req_q.cls != CLS_PREFETCH);

  always_comb begin
    if (respec_from_d) begin
      way_cls   = d_req_q.cls;
      way_scope = d_req_q.req.scope;
      way_given = d_req_q.req.way;
      way_hit   = d_hit;
      way_ranks = d_ranks;
      way_mask  = d_mask_now;
      for (int way = 0; way < NUM_WAYS; way++) begin
        way_valid[way] = d_row[way].valid && !d_bad[way];
        way_lock[way]  = d_row[way].lock && !d_bad[way];
      end
    end else begin
      way_cls   = c_req_q.cls;
      way_scope = c_req_q.req.scope;
      way_given = c_req_q.req.way;
      way_hit   = c_hit;
      way_ranks = c_ranks_q;
      way_mask  = c_mask_now;
      for (int way = 0; way < NUM_WAYS; way++) begin
        way_valid[way] = c_row_q[way].valid && !c_bad_q[way];
        way_lock[way]  = c_row_q[way].lock && !c_bad_q[way];
      end
    end
  end

  sbk_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_way_repl (
      .valid         (way_valid),
      .lock          (way_lock),
      .ranks         (way_ranks),
      .mask          (way_mask),
      .bypass        (way_bypass),
      .victim_way    (way_victim),
      .touch_way     ('0),
      .touched_ranks (way_touched),
      .demoted_ranks (way_demoted),
      .release_ways  ('0),
      .released_ranks(way_released)
  );

  assign way_line_next = (c_behind_fill && !respec_from_d) ? d_way : way_hit_index;

  always_comb begin
    way_hit_index = '0;
    for (int way = NUM_WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) way_hit_index = WAY_W'(way);
    end
    // the victim comes last, through one multiplexer
    if (way_cls == CLS_FILL) begin
      way_next = way_victim;
    end else if (way_cls == CLS_CORRECT || way_cls == CLS_SCRUB
                 || (way_cls == CLS_MAINT && way_scope != SCOPE_LINE)) begin
      way_next = way_given;
    end else begin
      way_next = way_line_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      respec_q <= 1'b0;
    end else if (respec_from_d) begin
      respec_q <= 1'b0;
    end else if (!hold_c) begin
      respec_q <= c_reway;
    end else begin
      respec_q <= d_valid_q && d_rechoose;
    end
  end

  // Copy of respec_q and d_valid_q together, which selects the D row for the victim search
  // without waiting for the wide fan-out of d_valid_q.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_reselect_q <= 1'b0;
    end else if (respec_from_d) begin
      d_reselect_q <= 1'b0;
    end else if (!hold_c) begin
      d_reselect_q <= c_reway && c_valid_q && !source_killed(kill, c_req_q.src);
    end else begin
      d_reselect_q <= hold_d && d_valid_q && d_rechoose;
    end
  end

  always_ff @(posedge clk) begin
    if (way_load) begin
      d_way     <= way_next;
      d_alt_way <= way_victim;
      d_bypass  <= way_bypass;
      d_mask_q  <= way_mask;
    end
  end

  // stage C to D
  logic same_tag_cd;

  assign same_tag_cd = line_tag(d_req_q.req.line, BANK_BITS, SET_BITS) == c_tag;

  // The hit of a patched row is taken on the D row, which can differ from the C row in a way
  // that C found uncorrectable.
  logic [NUM_WAYS-1:0] d_tag_equal;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      d_tag_equal[way] = d_row[way].tag == c_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (!hold_d) begin
      d_valid_q <= c_valid_q && !hold_c && !source_killed(kill, c_req_q.src);
    end
  end

  // A copy of d_valid_q without the prefetch, so that the hold of D gains no gate for it.
  logic d_holdable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_holdable_q <= 1'b0;
    end else if (!hold_d) begin
      d_holdable_q <= c_valid_q && !hold_c && !source_killed(kill, c_req_q.src) &&
          c_req_q.cls != CLS_PREFETCH;
    end
  end

  assign d_holdable = d_holdable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_req_q <= '0;
    end else if (!hold_c) begin
      d_req_q <= c_req_q;
    end
  end

  // The write data waits only for the hold of D, not for the tag check of C. When C alone holds,
  // D is empty in the next cycle and loads the same slot again one cycle later.
  always_ff @(posedge clk) begin
    if (!hold_d) begin
      d_wdata <= wbuf_data;
      d_wstrb <= wbuf_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (!hold_c) begin
      d_row   <= dec_tag_c ? tag_write_row : c_row_q;
      d_bad   <= dec_tag_c ? '0 : c_bad_q;
      d_corr  <= dec_tag_c ? '0 : c_corr_q;
      d_ranks <= dec_lru_c ? lru_write_ranks : c_ranks_q;
      d_flags <= dec_lru_c ? lru_write_flags : c_flags_q;
      d_match <= c_match | alloc_match;
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (dec_tag_c) begin
          d_hit[way] <= tag_write_row[way].valid
              && (tag_write_install[way] ? same_tag_cd : d_tag_equal[way]);
        end else begin
          d_hit[way] <= c_hit[way];
        end
      end
    end
  end

  assign d_valid = d_valid_q;
  assign d_req   = d_req_q;
  assign d_mask  = d_mask_q;

  // RAM writes one cycle after their decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_write_q <= 1'b0;
      lru_write_q <= 1'b0;
      lru_prev_q  <= 1'b0;
    end else begin
      tag_write_q <= tag_write;
      lru_write_q <= lru_write;
      lru_prev_q  <= lru_write_q;
    end
  end

  always_ff @(posedge clk) begin
    write_set_q       <= d_set;
    tag_write_ways_q  <= tag_write_ways;
    tag_write_row_q   <= tag_write_row;
    lru_write_ranks_q <= lru_write_ranks;
    lru_write_flags_q <= lru_write_flags;
    lru_prev_set_q    <= write_set_q;
    lru_prev_ranks_q  <= lru_write_ranks_q;
    lru_prev_flags_q  <= lru_write_flags_q;
  end

endmodule
