module sram_1p_bench #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              req;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] write_mask;
  logic [ WIDTH-1:0] read_data;

  sbk_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .write     (write),
      .addr      (addr),
      .write_data(write_data),
      .write_mask(write_mask),
      .read_data (read_data)
  );

  // behavioural array with a mask of the bits written so far
  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] known[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int part = 0; part < WIDTH; part += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        4
    ))
      0: return '1;
      1: return '0;
      2: return WIDTH'(1) << $urandom_range(WIDTH - 1);
      default: return random_word();
    endcase
  endfunction

  // rows used often, so that most reads meet written data
  logic [ADDR_W-1:0] hot_rows[16];

  function automatic logic [ADDR_W-1:0] random_row();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return hot_rows[$urandom_range(15)];
  endfunction

  // a run stops at its tenth error, so a broken design cannot fill the log
  localparam int unsigned ERROR_LIMIT = 10;

  task automatic fail(string message);
    errors++;
    $display("ERROR: sram_1p %0dx%0d: %s", DEPTH, WIDTH, message);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "FAIL sram_1p %0dx%0d: stopped at %0d errors", DEPTH, WIDTH, errors);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] expected_known;
    int unsigned reads;
    int unsigned checked_reads;
    int unsigned writes;
    bit read_pending;

    done = 1'b0;
    errors = 0;
    reads = 0;
    checked_reads = 0;
    writes = 0;
    hot_rows[0] = '0;
    hot_rows[1] = ADDR_W'(DEPTH - 1);
    for (int row = 2; row < 16; row++) begin
      hot_rows[row] = ADDR_W'($urandom_range(DEPTH - 1));
    end
    req = 1'b0;
    write = 1'b0;
    addr = '0;
    write_data = '0;
    write_mask = '0;
    for (int row = 0; row < DEPTH; row++) begin
      known[row] = '0;
    end
    expected_known = '0;
    expected = '0;

    if (u_dut.USE_FLOPS != (DEPTH * WIDTH <= 4096)) begin
      fail("flop or macro choice does not follow the size rule");
    end

    wait (rst_n);
    @(posedge clk);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      // drive one request
      #1;
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin
          req   = 1'b1;
          write = 1'b1;
        end
        4, 5, 6, 7: begin
          req   = 1'b1;
          write = 1'b0;
        end
        default: begin
          req   = 1'b0;
          write = 1'($urandom);
        end
      endcase
      addr = random_row();
      write_data = random_word();
      write_mask = random_mask();
      read_pending = req && !write;
      if (read_pending) begin
        expected = model[addr];
        expected_known = known[addr];
        reads++;
        checked_reads += int'(expected_known != '0);
      end
      if (req && write) begin
        model[addr] = (model[addr] & ~write_mask) | (write_data & write_mask);
        known[addr] = known[addr] | write_mask;
        writes++;
      end

      // a read shows the cycle after, and the output holds otherwise
      @(posedge clk);
      #1;
      if ((read_data & expected_known) !== (expected & expected_known)) begin
        fail($sformatf(
             "%s of row %0d gave %h, expected %h under %h",
             read_pending ? "read" : "held data",
             addr,
             read_data,
             expected,
             expected_known
             ));
      end
      req = 1'b0;
      @(negedge clk);
    end
    if (checked_reads < reads / 2) begin
      fail($sformatf("only %0d of %0d reads met written data", checked_reads, reads));
    end
    $display("sram_1p %0dx%0d: %0d reads (%0d of written data), %0d writes, %0d errors", DEPTH,
             WIDTH, reads, checked_reads, writes, errors);
    done = 1'b1;
  end

endmodule
