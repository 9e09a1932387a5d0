`timescale 1ns / 1ps

module sbk_llc_gls_tb;
  import sbk_pkg::*;
  import sbk_regs_pkg::*;

  // smallest build, as synthesized
  localparam int unsigned NUM_BANKS = 1;
  localparam int unsigned NUM_WAYS = 4;
  localparam int unsigned SETS_PER_BANK = 4;
  localparam int unsigned MSHRS_PER_BANK = 4;
  localparam int unsigned NUM_PARTITIONS = 8;
  localparam logic [31:0] BUILD0_EXPECTED = {
    8'(NUM_PARTITIONS), 8'(MSHRS_PER_BANK), 8'(NUM_BANKS), 8'(NUM_WAYS)
  };

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam logic [ADDR_W-1:0] LINE_ADDRESS = 40'h00_0000_1000;

  logic                            clk;
  logic                            rst_n;

  logic [           NUM_PORTS-1:0] s_awvalid;
  logic [           NUM_PORTS-1:0] s_awready;
  logic [    NUM_PORTS*S_ID_W-1:0] s_awid;
  logic [    NUM_PORTS*ADDR_W-1:0] s_awaddr;
  logic [         NUM_PORTS*8-1:0] s_awlen;
  logic [         NUM_PORTS*3-1:0] s_awsize;
  logic [         NUM_PORTS*2-1:0] s_awburst;
  logic [           NUM_PORTS-1:0] s_awlock;
  logic [         NUM_PORTS*4-1:0] s_awcache;
  logic [         NUM_PORTS*3-1:0] s_awprot;
  logic [         NUM_PORTS*4-1:0] s_awqos;
  logic [    NUM_PORTS*USER_W-1:0] s_awuser;
  logic [           NUM_PORTS-1:0] s_wvalid;
  logic [           NUM_PORTS-1:0] s_wready;
  logic [NUM_PORTS*AXI_DATA_W-1:0] s_wdata;
  logic [NUM_PORTS*AXI_STRB_W-1:0] s_wstrb;
  logic [           NUM_PORTS-1:0] s_wlast;
  logic [           NUM_PORTS-1:0] s_bvalid;
  logic [           NUM_PORTS-1:0] s_bready;
  logic [    NUM_PORTS*S_ID_W-1:0] s_bid;
  logic [         NUM_PORTS*2-1:0] s_bresp;
  logic [           NUM_PORTS-1:0] s_arvalid;
  logic [           NUM_PORTS-1:0] s_arready;
  logic [    NUM_PORTS*S_ID_W-1:0] s_arid;
  logic [    NUM_PORTS*ADDR_W-1:0] s_araddr;
  logic [         NUM_PORTS*8-1:0] s_arlen;
  logic [         NUM_PORTS*3-1:0] s_arsize;
  logic [         NUM_PORTS*2-1:0] s_arburst;
  logic [           NUM_PORTS-1:0] s_arlock;
  logic [         NUM_PORTS*4-1:0] s_arcache;
  logic [         NUM_PORTS*3-1:0] s_arprot;
  logic [         NUM_PORTS*4-1:0] s_arqos;
  logic [    NUM_PORTS*USER_W-1:0] s_aruser;
  logic [           NUM_PORTS-1:0] s_rvalid;
  logic [           NUM_PORTS-1:0] s_rready;
  logic [    NUM_PORTS*S_ID_W-1:0] s_rid;
  logic [NUM_PORTS*AXI_DATA_W-1:0] s_rdata;
  logic [         NUM_PORTS*2-1:0] s_rresp;
  logic [           NUM_PORTS-1:0] s_rlast;

  logic                            m_awvalid;
  logic                            m_awready;
  logic [              M_ID_W-1:0] m_awid;
  logic [              ADDR_W-1:0] m_awaddr;
  logic [                     7:0] m_awlen;
  logic [                     2:0] m_awsize;
  logic [                     1:0] m_awburst;
  logic                            m_awlock;
  logic [                     3:0] m_awcache;
  logic [                     2:0] m_awprot;
  logic [                     3:0] m_awqos;
  logic                            m_wvalid;
  logic                            m_wready;
  logic [          AXI_DATA_W-1:0] m_wdata;
  logic [          AXI_STRB_W-1:0] m_wstrb;
  logic                            m_wlast;
  logic                            m_bvalid;
  logic                            m_bready;
  logic [              M_ID_W-1:0] m_bid;
  logic [                     1:0] m_bresp;
  logic                            m_arvalid;
  logic                            m_arready;
  logic [              M_ID_W-1:0] m_arid;
  logic [              ADDR_W-1:0] m_araddr;
  logic [                     7:0] m_arlen;
  logic [                     2:0] m_arsize;
  logic [                     1:0] m_arburst;
  logic                            m_arlock;
  logic [                     3:0] m_arcache;
  logic [                     2:0] m_arprot;
  logic [                     3:0] m_arqos;
  logic                            m_rvalid;
  logic                            m_rready;
  logic [              M_ID_W-1:0] m_rid;
  logic [          AXI_DATA_W-1:0] m_rdata;
  logic [                     1:0] m_rresp;
  logic                            m_rlast;

  logic [          APB_ADDR_W-1:0] paddr;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [          APB_DATA_W-1:0] pwdata;
  logic [                     3:0] pstrb;
  logic [                     2:0] pprot;
  logic                            pready;
  logic [          APB_DATA_W-1:0] prdata;
  logic                            pslverr;

  logic                            irq_err;
  logic                            irq_epoch;
  logic                            irq_done;

  // The netlist has its parameters built in. The RTL run checks the testbench itself.
`ifdef SBK_GLS_RTL
  sbk_llc #(
      .NUM_BANKS        (NUM_BANKS),
      .NUM_WAYS         (NUM_WAYS),
      .SETS_PER_BANK    (SETS_PER_BANK),
      .MSHRS_PER_BANK   (MSHRS_PER_BANK),
      .UMON_SAMPLED_SETS(16),
      .NUM_PARTITIONS   (NUM_PARTITIONS)
  ) dut (
      .*
  );
`else
  sbk_llc dut (.*);
`endif

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // memory behind the master port
  // A line that was never written reads as a pattern of its beat address.
  logic [AXI_DATA_W-1:0] memory[logic [ADDR_W-1:0]];

  function automatic logic [AXI_DATA_W-1:0] memory_word(input logic [ADDR_W-1:0] address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return {4{address[31:0] ^ 32'h5A5A_0000}};
  endfunction

  logic              read_busy;
  logic [ADDR_W-1:0] read_address;
  logic [       7:0] read_left;
  logic [M_ID_W-1:0] read_id;
  logic              write_address_held;
  logic [ADDR_W-1:0] write_address;
  logic [M_ID_W-1:0] write_id;
  logic              write_response;

  assign m_arready = !read_busy;
  assign m_rvalid  = read_busy;
  assign m_rid     = read_id;
  assign m_rdata   = memory_word(read_address);
  assign m_rresp   = 2'b00;
  assign m_rlast   = read_busy && read_left == 0;
  assign m_awready = !write_address_held && !write_response;
  assign m_wready  = write_address_held;
  assign m_bvalid  = write_response;
  assign m_bid     = write_id;
  assign m_bresp   = 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy          <= 1'b0;
      write_address_held <= 1'b0;
      write_response     <= 1'b0;
    end else begin
      if (m_arvalid && m_arready) begin
        read_busy    <= 1'b1;
        read_address <= m_araddr;
        read_left    <= m_arlen;
        read_id      <= m_arid;
      end else if (m_rvalid && m_rready) begin
        read_address <= read_address + ADDR_W'(AXI_STRB_W);
        read_left    <= read_left - 8'd1;
        read_busy    <= read_left != 0;
      end
      if (m_awvalid && m_awready) begin
        write_address_held <= 1'b1;
        write_address      <= m_awaddr;
        write_id           <= m_awid;
      end
      if (m_wvalid && m_wready) begin
        memory[write_address] = memory_word(write_address);
        for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
          if (m_wstrb[lane]) begin
            memory[write_address][lane*8+:8] = m_wdata[lane*8+:8];
          end
        end
        write_address <= write_address + ADDR_W'(AXI_STRB_W);
        if (m_wlast) begin
          write_address_held <= 1'b0;
          write_response     <= 1'b1;
        end
      end
      if (m_bvalid && m_bready) begin
        write_response <= 1'b0;
      end
    end
  end

  // control outputs
  localparam int unsigned CONTROL_W = 5 * NUM_PORTS + 5 + 5;
  logic [CONTROL_W-1:0] control;
  assign control = {
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    pready,
    pslverr,
    irq_err,
    irq_epoch,
    irq_done
  };

  int unsigned errors = 0;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    paddr   = address;
    pwrite  = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    data = prdata;
    check(pslverr === 1'b0, $sformatf("APB read of 0x%03h: PSLVERR", address));
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // one full-line burst on port 0
  task automatic line_write(input logic [ADDR_W-1:0] address,
                            input logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] line);
    @(negedge clk);
    s_awaddr[0+:ADDR_W] = address;
    s_awlen[0+:8]       = 8'(BEATS_PER_LINE - 1);
    s_awsize[0+:3]      = 3'd4;
    s_awburst[0+:2]     = 2'b01;
    s_awid[0+:S_ID_W]   = S_ID_W'(3);
    s_awvalid[0]        = 1'b1;
    #1;
    while (s_awready[0] !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    s_awvalid[0] = 1'b0;
    for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
      s_wdata[0+:AXI_DATA_W] = line[beat];
      s_wstrb[0+:AXI_STRB_W] = '1;
      s_wlast[0]             = beat == BEATS_PER_LINE - 1;
      s_wvalid[0]            = 1'b1;
      @(negedge clk);
      while (s_wready[0] !== 1'b1) @(negedge clk);
      @(posedge clk);
      #1;
    end
    s_wvalid[0] = 1'b0;
    s_bready[0] = 1'b1;
    @(negedge clk);
    while (s_bvalid[0] !== 1'b1) @(negedge clk);
    check(s_bid[0+:S_ID_W] === S_ID_W'(3), "write response: wrong BID");
    check(s_bresp[0+:2] === 2'b00, "write response: not OKAY");
    @(posedge clk);
    #1;
  endtask

  task automatic line_read(input logic [ADDR_W-1:0] address,
                           output logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] line);
    @(negedge clk);
    s_araddr[0+:ADDR_W] = address;
    s_arlen[0+:8]       = 8'(BEATS_PER_LINE - 1);
    s_arsize[0+:3]      = 3'd4;
    s_arburst[0+:2]     = 2'b01;
    s_arid[0+:S_ID_W]   = S_ID_W'(5);
    s_arvalid[0]        = 1'b1;
    #1;
    while (s_arready[0] !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    s_arvalid[0] = 1'b0;
    s_rready[0]  = 1'b1;
    for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
      @(negedge clk);
      while (s_rvalid[0] !== 1'b1) @(negedge clk);
      line[beat] = s_rdata[0+:AXI_DATA_W];
      check(s_rid[0+:S_ID_W] === S_ID_W'(5), $sformatf("read beat %0d: wrong RID", beat));
      check(s_rresp[0+:2] === 2'b00, $sformatf("read beat %0d: not OKAY", beat));
      check(s_rlast[0] === (beat == BEATS_PER_LINE - 1), $sformatf("read beat %0d: RLAST", beat));
      @(posedge clk);
      #1;
    end
    s_rready[0] = 1'b0;
  endtask

  logic [    APB_DATA_W-1:0]                 data;
  logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] line;
  logic [BEATS_PER_LINE-1:0][AXI_DATA_W-1:0] written;

  initial begin
    {s_awvalid, s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awcache} = '0;
    {s_awprot, s_awqos, s_awuser, s_wvalid, s_wdata, s_wstrb, s_wlast, s_bready}     = '0;
    {s_arvalid, s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_arcache} = '0;
    {s_arprot, s_arqos, s_aruser, s_rready}                                          = '0;
    {paddr, psel, penable, pwrite, pwdata, pstrb, pprot}                             = '0;

    // reset from unknown register contents
    rst_n                                                                            = 1'b0;
    repeat (8) @(negedge clk);
    check(!$isunknown(control), $sformatf("in reset: control outputs %b", control));
    check(control == '0, "in reset: a ready, valid or interrupt is 1");
    rst_n = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check(!$isunknown(control), $sformatf("after reset: control outputs %b", control));
    end

    // identity and build
    apb_read(REG_ID_OFFSET, data);
    check(data === REG_ID_RESET, $sformatf("ID reads 0x%08h", data));
    apb_read(REG_BUILD0_OFFSET, data);
    check(data === BUILD0_EXPECTED, $sformatf(
          "BUILD0 reads 0x%08h, expected 0x%08h", data, BUILD0_EXPECTED));

    // end of the reset sweep
    do apb_read(REG_STATUS_OFFSET, data); while (data[REG_STATUS_INIT_DONE_LSB] !== 1'b1);

    // a read miss fills the line from memory
    line_read(LINE_ADDRESS, line);
    for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
      check(line[beat] === memory_word(LINE_ADDRESS + ADDR_W'(beat * AXI_STRB_W)), $sformatf(
            "fill beat %0d reads %h", beat, line[beat]));
    end

    // a write to the resident line and a read back
    for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
      written[beat] = {4{32'hC0DE_0000 + 32'(beat)}};
    end
    line_write(LINE_ADDRESS, written);
    line_read(LINE_ADDRESS, line);
    for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
      check(line[beat] === written[beat], $sformatf("read back beat %0d reads %h", beat, line[beat]
            ));
    end

    check(!$isunknown(control), "end: control outputs unknown");
    if (errors == 0) begin
      $display("PASS sbk_llc netlist at the smallest build, %0d cycles", cycle);
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
