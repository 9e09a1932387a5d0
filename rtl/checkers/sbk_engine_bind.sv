bind sbk_eng_queue sbk_port_queue_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_queue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .space     (space),
    .valid     (engine_q.valid),
    .issue     (engine_q.issue),
    .accept    (accept),
    .reject    (reject),
    .blocked   (blocked),
    .wake_level(wake_level),
    .tail      (tail),
    .issue_ptr (issue_ptr),
    .commit_ptr(commit_ptr)
);

bind sbk_eng_queue sbk_engine_sva #(
    .LANES         (sbk_pkg::NUM_ENGINES),
    .LANE_IS_ENGINE(1'b1),
    .ONE_PUSH      (1'b1),
    .HOLD          (1'b0),
    .HAS_DONE      (1'b0)
) u_engine_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (request),
    .push      (grant),
    .req       (offered),
    .withdraw  (1'b0),
    .rsp       ({sbk_pkg::NUM_ENGINES{stat.eng}}),
    .busy      (1'b1),
    .done      (1'b0),
    .done_event(1'b0)
);

bind sbk_lock sbk_engine_sva #(
    .LANES          (NUM_BANKS),
    .ENGINE         (sbk_pkg::ENG_LOCK),
    .DONE_WHILE_BUSY(1'b1)
) u_engine_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (active),
    .push      (push),
    .req       (request),
    .withdraw  (suspend_hit),
    .rsp       (rsp),
    .busy      (ctl.lock_busy),
    .done      (ctl.lock_done),
    .done_event(ctl.lock_done_event)
);

bind sbk_maint sbk_engine_sva #(
    .LANES (NUM_BANKS),
    .ENGINE(sbk_pkg::ENG_MAINT)
) u_engine_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (valid),
    .push      (push),
    .req       (request),
    .withdraw  (1'b0),
    .rsp       (rsp),
    .busy      (ctl.maint_busy),
    .done      (ctl.maint_done),
    .done_event(ctl.maint_done_event)
);

bind sbk_scrub sbk_engine_sva #(
    .LANES   (NUM_BANKS),
    .ENGINE  (sbk_pkg::ENG_SCRUB),
    .HAS_DONE(1'b0)
) u_engine_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (valid),
    .push      (push),
    .req       (request),
    .withdraw  (!running),
    .rsp       (rsp),
    .busy      (ctl.scrub_busy),
    .done      (1'b0),
    .done_event(1'b0)
);
