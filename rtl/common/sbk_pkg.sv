package sbk_pkg;

  // line and address geometry
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_LINE = LINE_W / WORD_W;
  localparam int unsigned DATA_ECC_W = 8;
  localparam int unsigned CODEWORD_W = WORD_W + DATA_ECC_W;
  localparam int unsigned LINE_CODE_W = WORDS_PER_LINE * CODEWORD_W;
  localparam int unsigned TAG_ECC_W = 7;

  // axi
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned IO_PORT = 4;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned BEATS_PER_LINE = LINE_W / AXI_DATA_W;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned S_ID_W = 4;
  localparam int unsigned USER_W = 4;
  localparam int unsigned M_ID_W = 6;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // maxima of the build parameters
  localparam int unsigned MAX_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned MAX_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned MAX_SETS = 256;
  localparam int unsigned MIN_SETS = 4;
  localparam int unsigned SET_W = 8;
  localparam int unsigned MIN_SET_BITS = 2;
  localparam int unsigned MAX_MSHRS = 16;
  localparam int unsigned MSHR_W = 4;
  localparam int unsigned MAX_PARTS = 16;
  localparam int unsigned PART_W = 4;
  localparam int unsigned MAX_SAMPLED_SETS = 64;

  // fixed sizes
  localparam int unsigned EB_ENTRIES = 16;
  localparam int unsigned EB_W = 4;
  localparam int unsigned RRB_LINES = 24;
  localparam int unsigned WBUF_SLOTS = 8;
  localparam int unsigned WSLOT_W = 3;
  localparam int unsigned RTAG_W = 6;
  localparam int unsigned MAX_TARGETS = 8;
  localparam int unsigned TARGET_W = 3;
  localparam int unsigned UMON_SLOTS = 8;
  localparam int unsigned UMON_SLOT_W = 3;
  localparam int unsigned UMON_CNT_W = 24;
  localparam int unsigned PTAG_W = 16;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned POISON_ENTRIES = 8;

  // Bank arbiter sources. The first NUM_SOURCES can be refused and wait; the prefetch queue is
  // the ninth source and is never refused, only dropped.
  localparam int unsigned NUM_SOURCES = 8;
  localparam int unsigned SRC_W = 4;
  localparam logic [SRC_W-1:0] SRC_ENGINE = 4'd5;
  localparam logic [SRC_W-1:0] SRC_FILL = 4'd6;
  localparam logic [SRC_W-1:0] SRC_CORRECT = 4'd7;
  localparam logic [SRC_W-1:0] SRC_PREFETCH = 4'd8;

  // engines behind the engine input of every bank; an engine request carries its engine in
  // the port field
  localparam int unsigned NUM_ENGINES = 3;
  localparam logic [PORT_W-1:0] ENG_LOCK = 3'd0;
  localparam logic [PORT_W-1:0] ENG_MAINT = 3'd1;
  localparam logic [PORT_W-1:0] ENG_SCRUB = 3'd2;

  // monitor counters per slot: C1 to C16, then the miss counter
  localparam int unsigned UMON_COUNTERS = 17;
  localparam int unsigned UMON_INDEX_W = 5;
  localparam int unsigned UMON_MISS_INDEX = 16;

  // prefetcher
  localparam int unsigned PF_MAX_STREAMS = 8;
  localparam int unsigned PF_LEVELS = 5;
  localparam int unsigned PF_LEVEL_W = 3;
  localparam logic [PF_LEVEL_W-1:0] PF_TOP_LEVEL = 3'd4;
  localparam int unsigned PF_QUEUE_DEPTH = 4;
  localparam int unsigned PF_FILTER_LINES = 8;
  localparam int unsigned PF_CANDIDATES = 2;
  localparam int unsigned PF_PAGE_LINES = 64;
  localparam int unsigned PF_INDEX_W = 6;
  localparam int unsigned PF_PAGE_W = LINE_ADDR_W - PF_INDEX_W;
  localparam int unsigned PF_STRIDE_W = PF_INDEX_W + 1;
  localparam int unsigned PF_CONF_W = 2;
  // accuracy thresholds in sixteenths, 0 to 16
  localparam int unsigned PF_THRESHOLD_W = 5;
  localparam int unsigned PF_EPOCH_MIN = 16;
  localparam int unsigned PF_EPOCH_CNT_W = 24;

  // request opcodes
  typedef enum logic [3:0] {
    OP_READ        = 4'd0,
    OP_WRITE       = 4'd1,
    OP_PRELOAD     = 4'd2,
    OP_RELEASE     = 4'd3,
    OP_CLEAN       = 4'd4,
    OP_INVAL       = 4'd5,
    OP_CLEAN_INVAL = 4'd6,
    OP_SCRUB       = 4'd7,
    OP_FILL        = 4'd8,
    OP_CORRECT     = 4'd9,
    OP_PREFETCH    = 4'd10
  } op_e;

  // Scope of an engine request. SCOPE_LINE names a line address. The other scopes, and every
  // release and scrub request, name one set by its line address with a zero tag, and SCOPE_SET_WAY,
  // SCOPE_PART and scrub requests name one way of it. SCOPE_PART acts only on a valid line owned
  // by the request's partition.
  typedef enum logic [1:0] {
    SCOPE_LINE    = 2'd0,
    SCOPE_SET_WAY = 2'd1,
    SCOPE_PART    = 2'd2
  } scope_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } resp_e;

  // reasons for a reject at stage D
  typedef enum logic [2:0] {
    RSN_NONE         = 3'd0,
    RSN_MSHR_FULL    = 3'd1,
    RSN_QUOTA        = 3'd2,
    RSN_TARGETS_FULL = 3'd3,
    RSN_LINE_BUSY    = 3'd4,
    RSN_CORRECT_BUSY = 3'd5,
    RSN_EB_FULL      = 3'd6
  } reason_e;

  // line request from a queue to a bank
  typedef struct packed {
    op_e                    op;
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
    logic [PORT_W-1:0]      port;
    logic [S_ID_W-1:0]      axi_id;
    logic [RTAG_W-1:0]      rtag;
    logic [WSLOT_W-1:0]     wslot;
    logic                   excl;
    logic                   full_line;
    scope_e                 scope;
    logic [WAY_W-1:0]       way;
    logic [MSHR_W-1:0]      mshr;
  } sbk_req_t;

  // outcome at stage D, seen by every source of the bank
  typedef struct packed {
    logic              valid;
    logic              accept;
    logic [SRC_W-1:0]  src;
    reason_e           reason;
    logic [MSHR_W-1:0] mshr;
  } sbk_dres_t;

  // levels that unblock a rejected queue
  typedef struct packed {
    logic                   mshr_free;
    logic [MAX_PARTS-1:0]   quota_free;
    logic [MAX_MSHRS-1:0]   mshr_busy;
    logic                   eb_free;
    logic                   correct_free;
    // a source refused on MSHR_FULL, QUOTA or EB_FULL waits behind an older one: not its turn
    logic [NUM_SOURCES-1:0] behind;
  } sbk_wake_t;

  // response from a bank or the eviction buffer to a port
  typedef struct packed {
    logic                      is_write;
    logic [PORT_W-1:0]         port;
    logic [RTAG_W-1:0]         rtag;
    resp_e                     resp;
    logic [BEATS_PER_LINE-1:0] beat_err;
    logic [LINE_W-1:0]         data;
  } sbk_rsp_t;

  // completion owed to a port when a bypass write is acknowledged
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [RTAG_W-1:0] rtag;
    logic              exokay;
    logic              poisoned;
  } sbk_target_t;

  typedef enum logic [1:0] {
    EB_VICTIM = 2'd0,
    EB_CLEAN  = 2'd1,
    EB_BYPASS = 2'd2
  } eb_kind_e;

  // eviction buffer reservation made at stage D
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]        line;
    eb_kind_e                      kind;
    logic                          full;
    logic [PART_W-1:0]             part;
    logic [MAX_TARGETS-1:0]        target_valid;
    sbk_target_t [MAX_TARGETS-1:0] targets;
  } sbk_eb_alloc_t;

  // line data into the eviction buffer from a bank victim register
  typedef struct packed {
    logic [EB_W-1:0]           idx;
    logic [LINE_W-1:0]         data;
    logic [LINE_BYTES-1:0]     strb;
    logic [WORDS_PER_LINE-1:0] poison;
  } sbk_eb_data_t;

  // per-bank events for the counters and the monitors, one pass at D per cycle
  typedef struct packed {
    // a port line request performed at D that counts as a hit or a miss
    logic                            hit;
    logic                            miss;
    logic [PART_W-1:0]               req_part;
    logic [LINE_ADDR_W-1:0]          req_line;
    // a way that becomes valid or changes owner, counted for its new owner
    logic                            occ_inc;
    logic [PART_W-1:0]               occ_inc_part;
    // ways that become invalid or change owner, counted for their old owner
    logic [MAX_WAYS-1:0]             occ_dec;
    logic [MAX_WAYS-1:0][PART_W-1:0] occ_dec_part;
    // a dirty line decided for write-back (victim, clean, relocation victim)
    logic                            writeback;
    logic [PART_W-1:0]               writeback_part;
    // a prefetch that allocated a miss entry, or a demand request that used a prefetch (a merge
    // into a prefetch entry or a hit on a prefetched line), counted for the prefetching partition
    logic                            pf_issued;
    logic                            pf_useful;
    logic [PART_W-1:0]               pf_part;
  } sbk_perf_evt_t;

  // line request of a port that trains its stream table, a registered copy of a queue push
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
  } sbk_pf_train_t;

  // result of an engine request, from the bank that performed it
  typedef struct packed {
    // an engine request performed at D, or the fill pass of a preload miss
    logic              valid;
    logic [PORT_W-1:0] engine;
    // a preload miss whose result comes at its fill pass
    logic              pending;
    // a preload line that was not locked
    logic              fail;
  } sbk_eng_rsp_t;

  // monitor directory outcome for one counter
  typedef struct packed {
    logic                    valid;
    logic [UMON_SLOT_W-1:0]  slot;
    logic [UMON_INDEX_W-1:0] index;
  } sbk_umon_evt_t;

  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_DATA_CORR    = 4'd1,
    ERR_DATA_UNCORR  = 4'd2,
    ERR_TAG_CORR     = 4'd3,
    ERR_TAG_UNCORR   = 4'd4,
    ERR_DN_WRITEBACK = 4'd5,
    ERR_DN_FILL      = 4'd6,
    ERR_POISON_FULL  = 4'd7,
    ERR_PARTITION    = 4'd8
  } err_type_e;

  // error log event
  typedef struct packed {
    logic                   valid;
    err_type_e              etype;
    logic [LINE_ADDR_W-1:0] line;
    logic [BANK_W-1:0]      bank;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
  } sbk_err_evt_t;

  // address split helpers
  function automatic logic [BANK_W-1:0] line_bank(input logic [LINE_ADDR_W-1:0] line,
                                                  input int unsigned bank_bits);
    logic [BANK_W-1:0] bank;
    bank = '0;
    for (int i = 0; i < BANK_W; i++) begin
      if (i < bank_bits) bank[i] = line[i];
    end
    return bank;
  endfunction

  function automatic logic [SET_W-1:0] line_set(input logic [LINE_ADDR_W-1:0] line,
                                                input int unsigned bank_bits,
                                                input int unsigned set_bits);
    logic [SET_W-1:0] set;
    set = SET_W'(line >> bank_bits);
    for (int i = 0; i < SET_W; i++) begin
      if (i >= set_bits) set[i] = 1'b0;
    end
    return set;
  endfunction

  // a PF_CFG level field held to the top level
  function automatic logic [PF_LEVEL_W-1:0] pf_limited(input logic [PF_LEVEL_W-1:0] value);
    return (value > PF_TOP_LEVEL) ? PF_TOP_LEVEL : value;
  endfunction

  // a level held in its partition's PF_CFG range, where a MIN above MAX counts as MAX
  function automatic logic [PF_LEVEL_W-1:0] pf_in_range(input logic [PF_LEVEL_W-1:0] level,
                                                        input logic [PF_LEVEL_W-1:0] min_level,
                                                        input logic [PF_LEVEL_W-1:0] max_level);
    logic [PF_LEVEL_W-1:0] top;
    logic [PF_LEVEL_W-1:0] bottom;
    top    = pf_limited(max_level);
    bottom = (pf_limited(min_level) > top) ? top : pf_limited(min_level);
    return (level > top) ? top : (level < bottom) ? bottom : level;
  endfunction

endpackage
