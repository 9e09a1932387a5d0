module tb_secded_tag;

  localparam int unsigned WIDTHS = 4;
  localparam int unsigned WATCHDOG_TIME = 10_000_000;
  // rows are balanced for the entry widths of the builds, 31 to 33 bits
  localparam int unsigned WIDTH[WIDTHS] = '{31, 32, 33, 57};

  logic        done  [WIDTHS];
  int unsigned errors[WIDTHS];

  for (genvar index = 0; index < WIDTHS; index++) begin : g_width
    secded_tag_bench #(
        .TAG_ENTRY_W  (WIDTH[index]),
        .CHECK_BALANCE(WIDTH[index] <= 33)
    ) u_bench (
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int unsigned total;
    #2;
    wait (done[0] && done[1] && done[2] && done[3]);
    total = 0;
    foreach (errors[index]) begin
      total += errors[index];
    end
    if (total == 0) begin
      $display("PASS tb_secded_tag: entry widths 31, 32, 33 and 57");
    end else begin
      $fatal(1, "FAIL tb_secded_tag: %0d errors", total);
    end
    $finish;
  end

  // watchdog, far behind the last decode
  initial begin
    #(WATCHDOG_TIME);
    $fatal(1, "FAIL tb_secded_tag: watchdog");
  end

endmodule
