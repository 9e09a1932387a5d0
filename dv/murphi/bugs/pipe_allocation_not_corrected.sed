# model: dv/murphi/sbk_pipe.m
# expect: copy:
# DR-1: the C-stage MSHR lookup is not corrected for the allocation made at D one cycle earlier
s/^      if last_d\.action = LAST_ALLOCATE then$/      if false then/
