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

bind sbk_llc sbk_progress_sva #(
    .NUM_BANKS     (NUM_BANKS),
    .MSHRS_PER_BANK(MSHRS_PER_BANK)
) u_progress_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awid   (s_awid),
    .s_awaddr (s_awaddr),
    .s_awlen  (s_awlen),
    .s_awsize (s_awsize),
    .s_awburst(s_awburst),
    .s_wvalid (s_wvalid),
    .s_wready (s_wready),
    .s_wlast  (s_wlast),
    .s_bvalid (s_bvalid),
    .s_bready (s_bready),
    .s_bid    (s_bid),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_arid   (s_arid),
    .s_araddr (s_araddr),
    .s_arlen  (s_arlen),
    .s_arsize (s_arsize),
    .s_arburst(s_arburst),
    .s_rvalid (s_rvalid),
    .s_rready (s_rready),
    .s_rid    (s_rid),
    .s_rlast  (s_rlast),
    .m_awvalid(m_awvalid),
    .m_awid   (m_awid),
    .m_bvalid (m_bvalid),
    .m_bready (m_bready),
    .m_bid    (m_bid),
    .m_arvalid(m_arvalid),
    .m_arid   (m_arid),
    .m_rvalid (m_rvalid),
    .m_rready (m_rready),
    .m_rid    (m_rid),
    .m_rlast  (m_rlast),
    .weight   (cfg.weight)
);

bind sbk_bank sbk_bank_req_sva #(
    .BANK_INDEX(BANK_INDEX),
    .NUM_BANKS (NUM_BANKS)
) u_bank_req_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (req.valid),
    .req_ready  (req.ready),
    .req_src    (req.src),
    .req_req    (req.req),
    .d_req      (d_req.req),
    .d_way      (d_way),
    .dres_valid (dres.valid),
    .dres_accept(dres.accept),
    .dres_src   (dres.src),
    .data_valid (data_valid),
    .data_op    (data_op),
    .read_way   (read_alt ? d_alt_way : d_way)
);

bind sbk_port sbk_port_rsp_sva #(
    .PORT_INDEX(PORT_INDEX),
    .NUM_BANKS (NUM_BANKS)
) u_port_rsp_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .queue_issue (queue_issue),
    .queue_req   (queue_req),
    .dres        (dres),
    .rsp_valid   (rsp_valid),
    .rsp_is_write(rsp.is_write),
    .rsp_port    (rsp.port),
    .rsp_rtag    (rsp.rtag)
);

bind sbk_llc sbk_bank_way_sva #(
    .NUM_BANKS(NUM_BANKS),
    .NUM_WAYS (NUM_WAYS)
) u_bank_way_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .bank_req(bank_req)
);
