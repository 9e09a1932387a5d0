bind sbk_alloc sbk_alloc_sva #(
    .NUM_WAYS      (NUM_WAYS),
    .NUM_PARTITIONS(NUM_PARTITIONS)
) u_alloc_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .epoch_end     (umon.epoch_end),
    .auto_alloc    (umon.auto_alloc),
    .bind_enable   (umon.bind_enable),
    .bind_part     (umon.bind_part),
    .pool          (umon.pool),
    .pin           (umon.pin),
    .min_ways      (umon.min_ways),
    .part_auto     (umon.part_auto),
    .active        (mask.active),
    .alloc_commit  (mask.alloc_commit),
    .alloc_part_sel(mask.alloc_part_sel),
    .alloc_mask    (mask.alloc_mask),
    .alloc_busy    (umon.alloc_busy),
    .alloc_err     (umon.alloc_err),
    .epoch_irq     (umon.epoch_irq),
    .member        (member_q),
    .way_count     (count_q),
    .granting      (state_q == ST_GRANT),
    .winner_valid  (winner.valid),
    .winner_extent (winner.extent),
    .remaining     (remaining_q)
);
