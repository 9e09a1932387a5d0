package sbk_bank_pkg;
  import sbk_pkg::*;

  // widest tag, at one bank and the fewest sets
  localparam int unsigned TAG_MAX_W = LINE_ADDR_W - MIN_SET_BITS;
  localparam int unsigned RANK_W = WAY_W;
  localparam int unsigned ENTRY_FLAGS_W = PART_W + 3;

  // pipeline response FIFO
  localparam int unsigned RSP_FIFO_DEPTH = 4;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);

  // decoded tag entry, tag zero-extended to the widest build
  typedef struct packed {
    logic [PART_W-1:0]    owner;
    logic                 lock;
    logic                 dirty;
    logic                 valid;
    logic [TAG_MAX_W-1:0] tag;
  } tag_entry_t;

  // what a request does in the bank, decoded once from source and opcode
  typedef enum logic [3:0] {
    CLS_READ     = 4'd0,
    CLS_WRITE    = 4'd1,
    CLS_FILL     = 4'd2,
    CLS_CORRECT  = 4'd3,
    CLS_PRELOAD  = 4'd4,
    CLS_RELEASE  = 4'd5,
    CLS_MAINT    = 4'd6,
    CLS_SCRUB    = 4'd7,
    CLS_PREFETCH = 4'd8,
    CLS_INVALID  = 4'd15
  } req_class_e;

  // request held in a pipeline stage
  typedef struct packed {
    logic [SRC_W-1:0] src;
    req_class_e       cls;
    sbk_req_t         req;
  } stage_req_t;

  // data RAM work decided at D
  typedef enum logic [3:0] {
    DOP_NONE    = 4'd0,
    DOP_READ    = 4'd1,
    DOP_WRITE   = 4'd2,
    DOP_RMW     = 4'd3,
    DOP_FILL    = 4'd4,
    DOP_CORRECT = 4'd5,
    DOP_BYPASS  = 4'd6,
    // line read at D and sent to the victim register at E (clean, relocation victim)
    DOP_CLEAN   = 4'd7,
    // line read at D and checked at E, with no response
    DOP_SCRUB   = 4'd8,
    // line read at D from one way and written at E into another (relocation)
    DOP_MOVE    = 4'd9
  } data_op_e;

  // response owed by a request that leaves D
  typedef struct packed {
    logic              valid;
    logic              is_write;
    logic [PORT_W-1:0] port;
    logic [RTAG_W-1:0] rtag;
    resp_e             resp;
  } rsp_info_t;

  // request merged into a miss entry
  typedef struct packed {
    logic              is_write;
    logic [PORT_W-1:0] port;
    logic [RTAG_W-1:0] rtag;
    resp_e             resp;
  } mshr_target_t;

  // target as a miss entry holds it, whose response is OKAY or EXOKAY until read out
  typedef struct packed {
    logic              is_write;
    logic [PORT_W-1:0] port;
    logic [RTAG_W-1:0] rtag;
    logic              exokay;
  } mshr_slot_t;

  // how a new miss entry gets its line
  typedef enum logic [1:0] {
    SRC_LINE_NONE    = 2'd0,
    SRC_LINE_MEMORY  = 2'd1,
    SRC_LINE_FORWARD = 2'd2,
    SRC_LINE_WAIT_EB = 2'd3
  } line_source_e;

  typedef enum logic [2:0] {
    MS_IDLE      = 3'd0,
    MS_WAIT_EB   = 3'd1,
    MS_FILL_REQ  = 3'd2,
    MS_FILL_WAIT = 3'd3,
    MS_FWD_WAIT  = 3'd4,
    MS_PASS      = 3'd5,
    MS_RESPOND   = 3'd6
  } mshr_state_e;

  function automatic req_class_e decode_class(input logic [SRC_W-1:0] src, input op_e op);
    req_class_e cls;
    cls = CLS_INVALID;
    if (src == SRC_FILL) begin
      if (op == OP_FILL) cls = CLS_FILL;
    end else if (src == SRC_CORRECT) begin
      if (op == OP_CORRECT) cls = CLS_CORRECT;
    end else if (src == SRC_PREFETCH) begin
      if (op == OP_PREFETCH) cls = CLS_PREFETCH;
    end else if (src == SRC_ENGINE) begin
      case (op)
        OP_PRELOAD:                         cls = CLS_PRELOAD;
        OP_RELEASE:                         cls = CLS_RELEASE;
        OP_CLEAN, OP_INVAL, OP_CLEAN_INVAL: cls = CLS_MAINT;
        OP_SCRUB:                           cls = CLS_SCRUB;
        default:                            cls = CLS_INVALID;
      endcase
    end else if (32'(src) < NUM_PORTS) begin
      if (op == OP_READ) cls = CLS_READ;
      else if (op == OP_WRITE) cls = CLS_WRITE;
    end
    return cls;
  endfunction

  // Only the sources that can be refused are ever killed, and the kill vector has no bit for the
  // prefetch source.
  function automatic logic source_killed(input logic [NUM_SOURCES-1:0] kill,
                                         input logic [SRC_W-1:0] src);
    logic [(2**SRC_W)-1:0] wide;
    wide = '0;
    wide[NUM_SOURCES-1:0] = kill;
    return wide[src];
  endfunction

  function automatic logic [TAG_MAX_W-1:0] line_tag(input logic [LINE_ADDR_W-1:0] line,
                                                    input int unsigned bank_bits,
                                                    input int unsigned set_bits);
    return TAG_MAX_W'(line >> (bank_bits + set_bits));
  endfunction

  // line address of a way from its tag, set and bank
  function automatic logic [LINE_ADDR_W-1:0] way_line(
      input logic [TAG_MAX_W-1:0] tag, input logic [SET_W-1:0] set, input logic [BANK_W-1:0] bank,
      input int unsigned bank_bits, input int unsigned set_bits);
    logic [LINE_ADDR_W-1:0] line;
    line = (LINE_ADDR_W'(tag) << (bank_bits + set_bits)) | (LINE_ADDR_W'(set) << bank_bits);
    for (int i = 0; i < BANK_W; i++) begin
      if (i < bank_bits) line[i] = bank[i];
    end
    return line;
  endfunction

  // beats whose words hold an uncorrectable error
  function automatic logic [BEATS_PER_LINE-1:0] beat_errors(
      input logic [WORDS_PER_LINE-1:0] word_errors);
    logic [BEATS_PER_LINE-1:0] beats;
    localparam int unsigned WordsPerBeat = WORDS_PER_LINE / BEATS_PER_LINE;
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      beats[beat] = |word_errors[beat*WordsPerBeat+:WordsPerBeat];
    end
    return beats;
  endfunction

  // words whose eight bytes are all set in a byte mask
  function automatic logic [WORDS_PER_LINE-1:0] full_words(input logic [LINE_BYTES-1:0] bytes);
    logic [WORDS_PER_LINE-1:0] words;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      words[word] = &bytes[word*8+:8];
    end
    return words;
  endfunction

  function automatic logic [WORDS_PER_LINE-1:0] touched_words(input logic [LINE_BYTES-1:0] bytes);
    logic [WORDS_PER_LINE-1:0] words;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      words[word] = |bytes[word*8+:8];
    end
    return words;
  endfunction

  function automatic logic [LINE_W-1:0] byte_merge(input logic [LINE_W-1:0] old_data,
                                                   input logic [LINE_W-1:0] new_data,
                                                   input logic [LINE_BYTES-1:0] bytes);
    logic [LINE_W-1:0] merged;
    for (int i = 0; i < LINE_BYTES; i++) begin
      merged[i*8+:8] = bytes[i] ? new_data[i*8+:8] : old_data[i*8+:8];
    end
    return merged;
  endfunction

  function automatic resp_e read_resp(input logic [BEATS_PER_LINE-1:0] beat_err, input resp_e base);
    return (&beat_err) ? RESP_SLVERR : base;
  endfunction

endpackage
