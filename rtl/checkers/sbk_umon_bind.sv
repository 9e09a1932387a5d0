bind sbk_umon_atd sbk_umon_sva #(
    .ROWS(ROWS),
    .ROW_W(ROW_W),
    .BANK_INDEX(BANK_INDEX),
    .BANK_BITS(BANK_BITS)
) u_umon_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .perf_counted (counted),
    .event_line   (perf.req_line),
    .taken        (taken.valid),
    .read_enable  (read_enable),
    .read_row     (read_q.row),
    .write_enable (write_enable_q),
    .write_valid  (write_q.valid),
    .write_row    (write_q.row),
    .write_data   (write_q.data),
    .compare_valid(cmp_q.valid),
    .compare_row  (cmp_q.row),
    .compare_base (cmp_base),
    .update_valid (upd_q.valid),
    .update_row   (upd_q.row),
    .update_base  ({upd_base, upd_chained_q ? write_q.data.rank : upd_base_q.rank}),
    .evt_valid    (evt.valid),
    .evt_index    (evt.index)
);

bind sbk_umon_ctr sbk_umon_ctr_sva u_umon_ctr_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (init_done),
    .bind_write(umon.bind_write),
    .epoch_end (epoch_end),
    .count     (count_q)
);
