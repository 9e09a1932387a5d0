# model: dv/murphi/sbk_pipe.m
# expect: deadlock
# DR-5: a queue blocked on MSHR count or quota wakes on a release pulse instead of a level
s/^    & !blocked(queue\[p\]\.block, queue\[p\]\.block_line, p)$/    \& queue[p].block != BLOCK_MSHR_FULL \& queue[p].block != BLOCK_QUOTA \& !blocked(queue[p].block, queue[p].block_line, p)/
s/^      if mshr\[m\]\.count = 0 then clear_mshr(m); end;$/      if mshr[m].count = 0 then clear_mshr(m); for q: port_t do if queue[q].block = BLOCK_MSHR_FULL | queue[q].block = BLOCK_QUOTA then queue[q].block := BLOCK_NONE; end; end; end;/
