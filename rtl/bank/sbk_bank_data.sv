module sbk_bank_data
  import sbk_pkg::*;
  import sbk_ecc_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned SETS_PER_BANK = 256
) (
    input logic clk,
    input logic rst_n,

    // work decided at D
    input logic                           data_valid,
    input data_op_e                       data_op,
    input logic      [         SET_W-1:0] data_set,
    input logic      [         WAY_W-1:0] data_way,
    input logic      [   LINE_ADDR_W-1:0] data_line,
    input logic      [        LINE_W-1:0] data_wdata,
    input logic      [    LINE_BYTES-1:0] data_wstrb,
    input logic      [WORDS_PER_LINE-1:0] data_poison,
    input logic                           data_victim,
    input logic      [          EB_W-1:0] data_eb_idx,
    input rsp_info_t                      data_rsp,

    // read at D, from registers ahead of the decision
    input logic             read_valid,
    input logic [SET_W-1:0] read_set,
    input logic [WAY_W-1:0] read_way,

    // bookings and set holds seen by D
    output logic             book_now,
    output logic             book_next,
    output logic             hold_m,
    output logic [SET_W-1:0] hold_m_set,
    output logic             hold_e,
    output logic [SET_W-1:0] hold_e_set,
    output logic [      1:0] rsp_inflight,

    // results at E
    output logic                     rsp_push,
    output sbk_rsp_t                 rsp_line,
    output logic                     victim_load,
    output sbk_eb_data_t             victim_line,
    output logic                     correct_push,
    output logic         [SET_W-1:0] correct_set,
    output logic         [WAY_W-1:0] correct_way,
    output logic                     scrub_end,
    output sbk_err_evt_t             data_err
);

  localparam int unsigned WAY_BITS = $clog2(NUM_WAYS);
  localparam int unsigned DATA_DEPTH = SETS_PER_BANK << WAY_BITS;
  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam int unsigned DATA_ADDR_W = SET_BITS + WAY_BITS;

  typedef logic [WORDS_PER_LINE-1:0] word_vec_t;

  function automatic logic [DATA_ADDR_W-1:0] row_of(input logic [SET_BITS-1:0] set,
                                                    input logic [WAY_BITS-1:0] way);
    return {set, way};
  endfunction

  // stage registers
  typedef struct packed {
    data_op_e               op;
    logic [SET_W-1:0]       set;
    logic [WAY_W-1:0]       way;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0]      wdata;
    logic [LINE_BYTES-1:0]  wstrb;
    word_vec_t              poison;
    logic                   victim;
    logic [EB_W-1:0]        eb_idx;
    rsp_info_t              rsp;
  } data_stage_t;

  logic                          m_valid_q;
  logic                          m_write_q;
  logic                          m_rewrite_q;
  logic                          e_rewrite_q;
  data_stage_t                   m_q;
  logic                          e_valid_q;
  data_stage_t                   e_q;
  logic        [LINE_CODE_W-1:0] e_code_q;
  logic        [LINE_CODE_W-1:0] ram_rdata;

  data_stage_t                   d_work;

  assign d_work.op     = data_op;
  assign d_work.set    = data_set;
  assign d_work.way    = data_way;
  assign d_work.line   = data_line;
  assign d_work.wdata  = data_wdata;
  assign d_work.wstrb  = data_wstrb;
  assign d_work.poison = data_poison;
  assign d_work.victim = data_victim;
  assign d_work.eb_idx = data_eb_idx;
  assign d_work.rsp    = data_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid_q   <= 1'b0;
      e_valid_q   <= 1'b0;
      m_write_q   <= 1'b0;
      m_rewrite_q <= 1'b0;
      e_rewrite_q <= 1'b0;
    end else begin
      m_valid_q <= data_valid;
      e_valid_q <= m_valid_q;
      m_write_q <= data_valid && (data_op == DOP_FILL || data_op == DOP_WRITE);
      m_rewrite_q <= data_valid && (data_op == DOP_RMW || data_op == DOP_CORRECT
          || data_op == DOP_MOVE);
      e_rewrite_q <= m_rewrite_q;
    end
  end

  // M takes the work of D in every cycle, because m_valid_q says whether it holds any, and the
  // load then waits for no decision
  always_ff @(posedge clk) begin
    m_q <= d_work;
    if (m_valid_q) begin
      e_q      <= m_q;
      e_code_q <= ram_rdata;
    end
  end

  // bookings: installs and full-word writes at M, rewrites at E
  assign book_now     = m_write_q || e_rewrite_q;
  assign book_next    = m_rewrite_q;
  assign hold_m       = m_rewrite_q;
  assign hold_m_set   = m_q.set;
  assign hold_e       = e_rewrite_q;
  assign hold_e_set   = e_q.set;
  assign rsp_inflight = 2'(m_valid_q && m_q.rsp.valid) + 2'(e_valid_q && e_q.rsp.valid);

  // decode of the line read at D
  logic      [WORDS_PER_LINE-1:0][WORD_W-1:0] e_corrected;
  word_vec_t                                  e_single;
  word_vec_t                                  e_double;
  logic      [        LINE_W-1:0]             e_line;

  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_decode
    // the error flags carry all that the syndrome says
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DATA_CHECK_W-1:0] syndrome;
    /* verilator lint_on UNUSEDSIGNAL */

    sbk_secded64_dec u_dec (
        .data          (e_code_q[word*CODEWORD_W+:WORD_W]),
        .check         (e_code_q[word*CODEWORD_W+WORD_W+:DATA_CHECK_W]),
        .data_corrected(e_corrected[word]),
        .syndrome      (syndrome),
        .single_error  (e_single[word]),
        .double_error  (e_double[word])
    );

    assign e_line[word*WORD_W+:WORD_W] = e_corrected[word];
  end

  // Partial writes merge at E and corrections rewrite the corrected words. A relocation writes
  // the whole line into its new way, corrected, and keeps uncorrectable words poisoned.
  logic      [LINE_W-1:0] e_merged;
  word_vec_t              e_written;
  word_vec_t              e_poisoned;
  logic                   e_is_rmw;
  logic                   e_is_move;

  assign e_is_rmw  = e_q.op == DOP_RMW;
  assign e_is_move = e_q.op == DOP_MOVE;
  assign e_merged  = e_is_rmw ? byte_merge(e_line, e_q.wdata, e_q.wstrb) : e_line;

  always_comb begin
    if (e_is_rmw) begin
      e_written  = touched_words(e_q.wstrb) | e_single;
      e_poisoned = e_double & ~full_words(e_q.wstrb);
    end else if (e_is_move) begin
      e_written  = '1;
      e_poisoned = e_double;
    end else begin
      e_written  = e_single;
      e_poisoned = '0;
    end
  end

  // one data RAM access per cycle, kept apart by the bookings made at D
  logic                        ram_req;
  logic                        ram_write;
  logic      [DATA_ADDR_W-1:0] ram_addr;
  logic      [     LINE_W-1:0] ram_words;
  word_vec_t                   ram_word_mask;
  word_vec_t                   ram_word_poison;
  logic      [LINE_CODE_W-1:0] ram_wdata;
  logic      [LINE_CODE_W-1:0] ram_mask;

  // Every RAM input comes from registers through one multiplexer. The read at D may belong to
  // a request that is held or rejected, and its data is then never used.
  always_comb begin
    ram_write = e_rewrite_q || m_write_q;
    ram_req   = ram_write || read_valid;
    if (e_rewrite_q) begin
      ram_addr        = row_of(e_q.set[SET_BITS-1:0], e_q.way[WAY_BITS-1:0]);
      ram_words       = e_merged;
      ram_word_mask   = e_written;
      ram_word_poison = e_poisoned;
    end else if (m_write_q) begin
      ram_addr        = row_of(m_q.set[SET_BITS-1:0], m_q.way[WAY_BITS-1:0]);
      ram_words       = m_q.wdata;
      ram_word_mask   = m_q.op == DOP_FILL ? '1 : full_words(m_q.wstrb);
      ram_word_poison = m_q.poison;
    end else begin
      ram_addr        = row_of(read_set[SET_BITS-1:0], read_way[WAY_BITS-1:0]);
      ram_words       = m_q.wdata;
      ram_word_mask   = '0;
      ram_word_poison = '0;
    end
  end

  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_encode
    logic [DATA_CHECK_W-1:0] check;

    sbk_secded64_enc u_enc (
        .data (ram_words[word*WORD_W+:WORD_W]),
        .check(check)
    );

    assign ram_wdata[word*CODEWORD_W+:CODEWORD_W] = {
      check ^ (ram_word_poison[word] ? DATA_POISON_FLIP : '0), ram_words[word*WORD_W+:WORD_W]
    };
    assign ram_mask[word*CODEWORD_W+:CODEWORD_W] = {CODEWORD_W{ram_word_mask[word]}};
  end

  // set bits above the build's sets are zero
  if (SET_BITS < SET_W) begin : g_short_sets
    logic unused_set_bits;
    assign unused_set_bits = ^read_set[SET_W-1:SET_BITS];
  end

  sbk_sram_1p #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(LINE_CODE_W)
  ) u_data_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (ram_req),
      .write     (ram_write),
      .addr      (ram_addr),
      .write_data(ram_wdata),
      .write_mask(ram_mask),
      .read_data (ram_rdata)
  );

  // response leaving E; a write that leaves part of a poisoned word poisoned fails
  logic [BEATS_PER_LINE-1:0] e_beat_err;
  logic                      e_read;
  logic                      e_write_poisoned;

  assign e_read = e_q.op == DOP_READ;
  assign e_beat_err = beat_errors(e_double);
  assign e_write_poisoned = e_is_rmw && |(e_double & touched_words(
      e_q.wstrb
  ) & ~full_words(
      e_q.wstrb
  ));

  always_comb begin
    rsp_push          = e_valid_q && e_q.rsp.valid;
    rsp_line.is_write = e_q.rsp.is_write;
    rsp_line.port     = e_q.rsp.port;
    rsp_line.rtag     = e_q.rsp.rtag;
    rsp_line.resp     = e_q.rsp.resp;
    rsp_line.beat_err = '0;
    rsp_line.data     = '0;
    if (e_read) begin
      rsp_line.beat_err = e_beat_err;
      rsp_line.resp     = read_resp(e_beat_err, e_q.rsp.resp);
      rsp_line.data     = e_line;
    end else if (!e_q.rsp.is_write && e_q.rsp.resp == RESP_SLVERR) begin
      rsp_line.beat_err = '1;
    end else if (e_write_poisoned) begin
      rsp_line.resp = RESP_SLVERR;
    end
  end

  // victim register load: dirty victims, cleans and bypass writes
  always_comb begin
    victim_load        = e_valid_q && ((e_q.op == DOP_FILL && e_q.victim) || e_q.op == DOP_BYPASS
        || e_q.op == DOP_CLEAN);
    victim_line.idx = e_q.eb_idx;
    victim_line.data = e_line;
    victim_line.strb = '1;
    victim_line.poison = e_double;
    if (e_q.op == DOP_BYPASS) begin
      victim_line.data   = e_q.wdata;
      victim_line.strb   = e_q.wstrb;
      victim_line.poison = e_q.poison & touched_words(e_q.wstrb);
    end
  end

  // a corrected read or scrub queues a rewrite of its line
  logic e_scrub;

  assign e_scrub      = e_q.op == DOP_SCRUB;
  assign correct_push = e_valid_q && (e_read || e_scrub) && |e_single;
  assign correct_set  = e_q.set;
  assign correct_way  = e_q.way;
  assign scrub_end    = e_valid_q && e_scrub;

  // data errors found on the way out
  logic e_checked;

  assign e_checked = e_valid_q && (e_read || e_is_rmw || e_scrub || e_q.op == DOP_CLEAN
      || (e_q.op == DOP_FILL && e_q.victim));

  always_comb begin
    data_err.valid = e_checked && |(e_single | e_double);
    data_err.etype = |e_double ? ERR_DATA_UNCORR : ERR_DATA_CORR;
    data_err.line  = e_q.line;
    data_err.bank  = BANK_W'(BANK_INDEX);
    data_err.set   = e_q.set;
    data_err.way   = e_q.way;
  end

endmodule
