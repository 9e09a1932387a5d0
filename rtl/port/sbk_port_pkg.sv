package sbk_port_pkg;
  import sbk_pkg::*;

  // AxBURST encodings
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // sizes inside one port
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned LEN_W = 8;
  // a wrapping burst has at most 16 beats, so its length fits in the low bits
  localparam int unsigned WRAP_LEN_W = 4;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned LINE_COUNT_W = 9;
  localparam int unsigned SLOT_W = $clog2(RRB_LINES);
  // slot indexes can name this many slots, so arrays read by one are padded to it
  localparam int unsigned SLOT_SPAN = 2 ** SLOT_W;
  localparam int unsigned WRITE_TAGS = 32;
  localparam int unsigned WTAG_W = $clog2(WRITE_TAGS);
  // a queued request's tag, a read slot or a write tag, widened to the bank's tag on issue
  localparam int unsigned QUEUE_TAG_W = (SLOT_W > WTAG_W) ? SLOT_W : WTAG_W;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned NUM_IDS = 2 ** S_ID_W;
  localparam int unsigned BANK_SEL_W = 2;

  // AR or AW as held in the address register
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [SIZE_W-1:0] size;
    logic [1:0]        burst;
    logic              lock;
    logic [USER_W-1:0] user;
  } axi_addr_t;

  // line request as kept in a port queue
  typedef struct packed {
    logic                   write;
    logic [LINE_ADDR_W-1:0] line;
    logic [PART_W-1:0]      part;
    logic [S_ID_W-1:0]      axi_id;
    logic [QUEUE_TAG_W-1:0] rtag;
    logic [WSLOT_W-1:0]     wslot;
    logic                   excl;
    logic                   full_line;
  } line_req_t;

  // read burst as the beat generator replays it
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [PAGE_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [SIZE_W-1:0] size;
    logic [1:0]        burst;
    logic              part_err;
  } read_desc_t;

  // R beat toward the output register
  typedef struct packed {
    logic [S_ID_W-1:0]     id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } r_beat_t;

  // B response toward the output register
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [1:0]        resp;
  } b_beat_t;

  // bytes of one beat
  function automatic logic [PAGE_W-1:0] size_bytes(input logic [SIZE_W-1:0] size);
    return PAGE_W'(1) << size;
  endfunction

  // byte window of a wrapping burst, minus one; wrapping lengths are 2, 4, 8 or 16 beats
  function automatic logic [PAGE_W-1:0] wrap_mask(input logic [3:0] wrap_len,
                                                  input logic [SIZE_W-1:0] size);
    return (PAGE_W'(wrap_len) << size) | (size_bytes(size) - 1'b1);
  endfunction

  // address of the next beat
  function automatic logic [ADDR_W-1:0] next_beat_addr(
      input logic [ADDR_W-1:0] addr, input logic [SIZE_W-1:0] size, input logic [3:0] wrap_len,
      input logic [1:0] burst);
    logic [ADDR_W-1:0] step;
    logic [ADDR_W-1:0] ones;
    logic [ADDR_W-1:0] incr;
    logic [ADDR_W-1:0] window;
    step = ADDR_W'(size_bytes(size));
    incr[PAGE_W-1:0] = (addr[PAGE_W-1:0] & ~(step[PAGE_W-1:0] - 1'b1)) + step[PAGE_W-1:0];

    // Only a burst that breaks the 4 KiB rule carries into the page bits. That carry is a prefix
    // AND of the address bits, so it takes log2 of the width in gates and never ripples.
    ones = addr | (step - 1'b1);
    for (int distance = 1; distance < ADDR_W; distance *= 2) begin
      for (int i = ADDR_W - 1; i >= distance; i--) ones[i] = ones[i] & ones[i-distance];
    end
    for (int i = PAGE_W; i < ADDR_W; i++) incr[i] = addr[i] ^ ones[i-1];
    window = ADDR_W'(wrap_mask(wrap_len, size));
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return (addr & ~window) | (incr & window);
      default:     return incr;
    endcase
  endfunction

  // whether the next beat is in another line, from the low address bits alone
  function automatic logic leaves_line(input logic [PAGE_W-1:0] addr, input logic [SIZE_W-1:0] size,
                                       input logic [3:0] wrap_len, input logic [1:0] burst);
    logic [       PAGE_W-1:0] below;
    logic [       PAGE_W-1:0] ones;
    logic [PAGE_W-1:OFFSET_W] changes;
    logic [PAGE_W-1:OFFSET_W] window;
    below = size_bytes(size) - 1'b1;
    ones  = addr | below;
    for (int i = OFFSET_W; i < PAGE_W; i++) begin
      changes[i] = below[i] ? addr[i] : &(ones | ~((PAGE_W'(1) << i) - 1'b1));
    end
    window = (burst == BURST_WRAP) ? (PAGE_W - OFFSET_W)'(wrap_mask(wrap_len, size) >> OFFSET_W) :
        '1;
    return burst != BURST_FIXED && |(window & changes);
  endfunction

  // byte lanes that carry data for a beat at this address
  function automatic logic [AXI_STRB_W-1:0] lane_mask(input logic [3:0] offset,
                                                      input logic [SIZE_W-1:0] size);
    logic [  AXI_STRB_W:0] span;
    logic [           3:0] aligned;
    logic [AXI_STRB_W-1:0] upper;
    span    = ((AXI_STRB_W + 1)'(1) << size_bytes(size)) - 1'b1;
    aligned = offset & ~4'(size_bytes(size) - 1'b1);
    upper   = AXI_STRB_W'(span << aligned);
    return upper & ({AXI_STRB_W{1'b1}} << offset);
  endfunction

  // total bytes of an incrementing or wrapping burst
  function automatic logic [PAGE_W:0] burst_bytes(input logic [LEN_W-1:0] len,
                                                  input logic [SIZE_W-1:0] size);
    return (PAGE_W + 1)'({1'b0, len} + 1'b1) << size;
  endfunction

  // end of an incrementing burst, counted in bytes from the start of its first line
  function automatic logic [PAGE_W:0] incr_end(input logic [OFFSET_W-1:0] offset,
                                               input logic [LEN_W-1:0] len,
                                               input logic [SIZE_W-1:0] size);
    logic [OFFSET_W-1:0] size_mask;
    logic [OFFSET_W-1:0] start;
    size_mask = OFFSET_W'(size_bytes(size) - 1'b1);
    start = offset & ~size_mask;
    return (PAGE_W + 1)'(start) + burst_bytes(len, size);
  endfunction

  // line requests of a burst: one per line touched, one per beat when fixed
  function automatic logic [LINE_COUNT_W-1:0] line_count(
      input logic [OFFSET_W-1:0] offset, input logic [LEN_W-1:0] len, input logic [SIZE_W-1:0] size,
      input logic [1:0] burst);
    logic [PAGE_W:0] span_end;
    span_end = incr_end(offset, len, size) - 1'b1;
    case (burst)
      BURST_FIXED: return LINE_COUNT_W'(len) + 1'b1;
      BURST_WRAP: begin
        if (burst_bytes(len, size) <= (PAGE_W + 1)'(LINE_BYTES)) return LINE_COUNT_W'(1);
        return LINE_COUNT_W'(burst_bytes(len, size) >> OFFSET_W);
      end
      default: return LINE_COUNT_W'(span_end >> OFFSET_W) + 1'b1;
    endcase
  endfunction

  // every byte of the burst lies in its first line
  function automatic logic within_one_line(input logic [OFFSET_W-1:0] offset,
                                           input logic [LEN_W-1:0] len,
                                           input logic [SIZE_W-1:0] size, input logic [1:0] burst);
    case (burst)
      BURST_FIXED: return 1'b1;
      BURST_WRAP:  return burst_bytes(len, size) <= (PAGE_W + 1)'(LINE_BYTES);
      default:     return incr_end(offset, len, size) <= (PAGE_W + 1)'(LINE_BYTES);
    endcase
  endfunction

  // a wrapping burst that comes back to the unfinished part of its first line
  function automatic logic wraps_to_first_line(
      input logic [OFFSET_W-1:0] offset, input logic [LEN_W-1:0] len, input logic [SIZE_W-1:0] size,
      input logic [1:0] burst);
    return burst == BURST_WRAP && burst_bytes(len, size) > (PAGE_W + 1)'(LINE_BYTES) &&
        offset != '0;
  endfunction

  // line after this one in request order
  function automatic logic [LINE_ADDR_W-1:0] next_line(
      input logic [LINE_ADDR_W-1:0] line, input logic [3:0] wrap_len, input logic [SIZE_W-1:0] size,
      input logic [1:0] burst);
    logic [LINE_ADDR_W-1:0] window;
    logic [LINE_ADDR_W-1:0] ones;
    logic [LINE_ADDR_W-1:0] incr;
    window = LINE_ADDR_W'(wrap_mask(wrap_len, size) >> OFFSET_W);

    // increment with a prefix AND for the carries, as in the beat address
    ones   = line;
    for (int distance = 1; distance < LINE_ADDR_W; distance *= 2) begin
      for (int i = LINE_ADDR_W - 1; i >= distance; i--) ones[i] = ones[i] & ones[i-distance];
    end
    incr[0] = !line[0];
    for (int i = 1; i < LINE_ADDR_W; i++) incr[i] = line[i] ^ ones[i-1];

    case (burst)
      BURST_FIXED: return line;
      BURST_WRAP:  return (line & ~window) | (incr & window);
      default:     return incr;
    endcase
  endfunction

  // response of one beat from its line response
  function automatic logic [1:0] beat_resp(input logic beat_err, input resp_e line_resp);
    if (beat_err || line_resp == RESP_SLVERR || line_resp == RESP_DECERR) return RESP_SLVERR;
    if (line_resp == RESP_EXOKAY) return RESP_EXOKAY;
    return RESP_OKAY;
  endfunction

  // bank of a line as a small index
  function automatic logic [BANK_SEL_W-1:0] bank_of(input logic [LINE_ADDR_W-1:0] line,
                                                    input int unsigned num_banks);
    return BANK_SEL_W'(line_bank(line, $clog2(num_banks)));
  endfunction

endpackage
