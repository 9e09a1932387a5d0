module sram_2p_bench #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              write_en;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;

  sbk_sram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // behavioural array with the rows written so far
  logic [ WIDTH-1:0] model   [DEPTH];
  bit                written [DEPTH];

  // rows used often, so that most reads meet written data
  logic [ADDR_W-1:0] hot_rows[   16];

  function automatic logic [ADDR_W-1:0] random_row();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return hot_rows[$urandom_range(15)];
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int part = 0; part < WIDTH; part += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int unsigned ERROR_LIMIT = 10;

  task automatic fail(string message);
    errors++;
    $display("ERROR: sram_2p %0dx%0d: %s", DEPTH, WIDTH, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "FAIL sram_2p %0dx%0d: stopped at %0d errors", DEPTH, WIDTH, errors);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] expected;
    bit expected_known;
    int unsigned reads;
    int unsigned checked_reads;
    int unsigned writes;
    int unsigned both;

    done = 1'b0;
    errors = 0;
    reads = 0;
    checked_reads = 0;
    writes = 0;
    both = 0;
    write_en = 1'b0;
    write_addr = '0;
    write_data = '0;
    read_en = 1'b0;
    read_addr = '0;
    hot_rows[0] = '0;
    hot_rows[1] = ADDR_W'(DEPTH - 1);
    for (int row = 2; row < 16; row++) begin
      hot_rows[row] = ADDR_W'($urandom_range(DEPTH - 1));
    end
    for (int row = 0; row < DEPTH; row++) begin
      written[row] = 1'b0;
    end
    expected = '0;
    expected_known = 1'b0;

    if (u_dut.USE_FLOPS != (DEPTH * WIDTH <= 4096)) begin
      fail("flop or macro choice does not follow the size rule");
    end

    wait (rst_n);
    @(posedge clk);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      // drive both ports, never on one row together
      #1;
      write_en = $urandom_range(1);
      read_en = $urandom_range(1);
      write_addr = random_row();
      write_data = random_word();
      read_addr = random_row();
      if (DEPTH > 1) begin
        while (write_en && read_addr == write_addr) begin
          read_addr = random_row();
        end
      end else begin
        read_en = read_en && !write_en;
      end
      if (read_en) begin
        expected = model[read_addr];
        expected_known = written[read_addr];
        reads++;
        checked_reads += int'(expected_known);
      end
      if (write_en) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
        writes++;
      end
      both += int'(read_en && write_en);

      // a read shows the cycle after, and the output holds otherwise
      @(posedge clk);
      #1;
      if (expected_known && read_data !== expected) begin
        fail($sformatf(
             "%s of row %0d gave %h, expected %h",
             read_en ? "read" : "held data",
             read_addr,
             read_data,
             expected
             ));
      end
      write_en = 1'b0;
      read_en  = 1'b0;
      @(negedge clk);
    end
    if (checked_reads < reads / 2) begin
      fail($sformatf("only %0d of %0d reads met written data", checked_reads, reads));
    end
    $display("sram_2p %0dx%0d: %0d reads (%0d of written data), %0d writes, %0d together", DEPTH,
             WIDTH, reads, checked_reads, writes, both);
    done = 1'b1;
  end

endmodule
