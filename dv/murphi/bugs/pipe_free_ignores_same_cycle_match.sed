# model: dv/murphi/sbk_pipe.m
# expect: deadlock
# expect: message: forwarded data for another line
# an entry whose B returns is freed unless an MSHR waited on it before this cycle's D
/^    row_at_start: row_t;$/a\
    waited_at_start: boolean;
/^  respond_step();$/i\
  waited_at_start := write_back & forward_waiters(write_back_entry);
/^    eb\[e\]\.state := E_DONE;$/a\
    if !waited_at_start then free_eb(e); end;
