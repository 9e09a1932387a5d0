bind sbk_port sbk_port_sva u_port_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .awvalid    (axi.awvalid),
    .awready    (axi.awready),
    .awid       (axi.awid),
    .aw_payload ({axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awlock, axi.awuser}),
    .wvalid     (axi.wvalid),
    .wready     (axi.wready),
    .wlast      (axi.wlast),
    .w_payload  ({axi.wdata, axi.wstrb, axi.wlast}),
    .bvalid     (axi.bvalid),
    .bready     (axi.bready),
    .bid        (axi.bid),
    .bresp      (axi.bresp),
    .arvalid    (axi.arvalid),
    .arready    (axi.arready),
    .arid       (axi.arid),
    .ar_payload ({axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arlock, axi.aruser}),
    .rvalid     (axi.rvalid),
    .rready     (axi.rready),
    .rid        (axi.rid),
    .rdata      (axi.rdata),
    .rresp      (axi.rresp),
    .rlast      (axi.rlast),
    .err_valid  (err_valid),
    .err_ready  (err_ready),
    .err_line   (err_line),
    .read_push  (rd_grant),
    .read_line  (rd_req.line),
    .read_part  (rd_req.part),
    .read_excl  (rd_req.excl),
    .read_fixed (ar.burst == sbk_port_pkg::BURST_FIXED),
    .write_push (wr_grant),
    .write_line (wr_req.line),
    .write_part (wr_req.part),
    .write_excl (wr_req.excl),
    .write_fixed(aw.burst == sbk_port_pkg::BURST_FIXED),
    .train      (train)
);

bind sbk_port_queue sbk_port_queue_sva #(
    .DEPTH(sbk_port_pkg::QUEUE_DEPTH),
    .PTR_W(PTR_W)
) u_queue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .space     (space),
    .valid     (valid),
    .issue     (issue),
    .accept    (accept),
    .reject    (reject),
    .blocked   (blocked),
    .wake_level(wake_level),
    .tail      (tail),
    .issue_ptr (issue_ptr),
    .commit_ptr(commit_ptr)
);

bind sbk_port_rrb sbk_port_rrb_sva #(
    .SLOTS (sbk_pkg::RRB_LINES),
    .SLOT_W(sbk_port_pkg::SLOT_W),
    .ID_W  (sbk_pkg::S_ID_W)
) u_rrb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_avail(alloc_avail),
    .alloc_index(alloc_index),
    .fill       (fill),
    .fill_index (fill_index),
    .pop        (pop),
    .pop_index  (pop_index),
    .pop_id     (pop_id),
    .pop_desc_id(desc[pop_index].id),
    .free       (free),
    .free_index (free_index),
    .read       (read),
    .read_index (read_index),
    .free_mask  (free_mask),
    .filled     (filled),
    .head_flag  (head_flag)
);

bind sbk_port_b sbk_port_b_sva #(
    .TAGS   (sbk_port_pkg::WRITE_TAGS),
    .TAG_W  (sbk_port_pkg::WTAG_W),
    .ID_W   (sbk_pkg::S_ID_W),
    .COUNT_W(sbk_port_pkg::LINE_COUNT_W)
) u_b_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .alloc     (alloc),
    .tag_index (tag_index),
    .send      (send),
    .pick_index(pick_index),
    .done_valid(done_valid_q),
    .done_tag  (done_tag_q),
    .valid     (valid),
    .id        (id),
    .count     (count)
);

bind sbk_bank_arb sbk_bank_arb_sva #(
    .TURN_W(SHARED_W)
) u_arb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_valid   (port_valid),
    .port_issue   (port_issue),
    .engine_valid (engine_q.valid),
    .engine_issue (engine_q.issue),
    .fill_valid   (fill_q.valid),
    .fill_issue   (fill_q.issue),
    .correct_valid(correct_q.valid),
    .correct_issue(correct_q.issue),
    .pf_valid     (pf_q.valid),
    .pf_issue     (pf_q.issue),
    .req_valid    (bank_req.valid),
    .req_ready    (bank_req.ready),
    .req_src      (bank_req.src),
    .turn         (turn),
    .used         (used)
);

bind sbk_rsp_router sbk_rsp_router_sva #(
    .SOURCES(SOURCES)
) u_router_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .source_valid(source_valid),
    .source_ready(source_ready),
    .source_rsp  (source_rsp),
    .port_valid  (port_valid),
    .port_rsp    (port_rsp),
    .grant       (grant)
);

bind sbk_xmon sbk_xmon_sva #(
    .NUM_BANKS(NUM_BANKS),
    .ENTRIES  (ENTRIES),
    .ENTRY_W  ($bits(entry_q[0]))
) u_xmon_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .entry(entry_q),
    .check(check),
    .hit  (hit),
    .hit_q(hit_q)
);
