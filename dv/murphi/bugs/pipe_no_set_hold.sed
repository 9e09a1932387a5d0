# model: dv/murphi/sbk_pipe.m
# expect: data:
# DR-3: a younger request uses the set between the read and the write of a read-modify-write
s/^    if merge_write\.valid | merged then$/    if false then/
