bind sbk_pf_fifo sbk_fifo_sva #(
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

bind sbk_pf sbk_pf_sva #(
    .NUM_BANKS     (NUM_BANKS),
    .NUM_PARTITIONS(NUM_PARTITIONS)
) u_pf_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(head_valid),
    .take      (take),
    .bank_take (bank_take),
    .epoch_end (epoch_end_q),
    .min_level (ctl.min_level),
    .max_level (ctl.max_level),
    .level     (level)
);

bind sbk_pf_stream sbk_pf_stream_sva #(
    .PF_STREAMS(PF_STREAMS)
) u_pf_stream_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .train_valid(train.valid),
    .page       (page),
    .entry      (entry_q),
    .match      (match),
    .trained    (trained),
    .rank       (rank_q),
    .room       (room),
    .fire       (fire),
    .send       (send),
    .send_line  (send_cand.line),
    .owed_page  (owed_page),
    .owed_valid (owed_q.valid),
    .owed_left  (owed_q.left)
);

bind sbk_pf_queue sbk_pf_queue_sva #(
    .BANK_INDEX(BANK_INDEX),
    .BANK_BITS (BANK_BITS)
) u_pf_queue_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .picked      (picked),
    .push        (push),
    .push_line   (candidate.line),
    .count       (count_q),
    .filter      (filter_q),
    .filter_valid(filter_valid_q),
    .valid       (pf_q.valid),
    .req         (pf_q.req),
    .issue       (pf_q.issue)
);
