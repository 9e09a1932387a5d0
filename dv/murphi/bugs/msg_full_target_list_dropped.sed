# model: dv/murphi/sbk_msg.m
# expect: lost:
# DR-4: a request that finds the target list full is accepted and dropped
/^    if mshr\[m\]\.count = TARGETS then$/{n;s/reject(p, BLOCK_LINE, r\.line);/accept(p);/;}
