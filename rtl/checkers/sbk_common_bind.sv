bind sbk_fifo sbk_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind sbk_sram_1p sbk_sram_1p_sva #(
    .DEPTH(DEPTH)
) u_sram_1p_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .write(write),
    .addr (addr)
);

bind sbk_sram_2p sbk_sram_2p_sva #(
    .DEPTH(DEPTH)
) u_sram_2p_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_en  (write_en),
    .write_addr(write_addr),
    .read_en   (read_en),
    .read_addr (read_addr)
);
