bind sbk_bank sbk_tag_array_sva #(
    .SETS_PER_BANK(SETS_PER_BANK),
    .NUM_WAYS     (NUM_WAYS)
) u_tag_array_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .ram_write   (u_pipe.tag_ram_req && u_pipe.tag_ram_write),
    .ram_set     (u_pipe.tag_ram_addr),
    .ram_ways    (u_pipe.tag_ram_write_ways),
    .ram_row     (u_pipe.tag_ram_write_row),
    .tag_write   (tag_write),
    .write_ways  (tag_write_ways),
    .install_ways(tag_write_install),
    .write_row   (tag_write_row),
    .part        (d_req.req.part),
    .cfg_mask    (cfg.mask)
);

bind sbk_port sbk_port_order_sva u_port_order_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .ar_take(axi.arvalid && axi.arready),
    .ar_id  (axi.arid),
    .ar_len (axi.arlen),
    .r_take (axi.rvalid && axi.rready),
    .r_id   (axi.rid),
    .r_last (axi.rlast),
    .r_valid(axi.rvalid),
    .aw_take(axi.awvalid && axi.awready),
    .aw_id  (axi.awid),
    .b_take (axi.bvalid && axi.bready),
    .b_id   (axi.bid),
    .b_valid(axi.bvalid)
);
