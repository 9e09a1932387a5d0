# model: dv/murphi/sbk_pipe.m
# expect: ram:
# D uses the data RAM in a cycle booked by a pending write
s/^    if booked then$/    if false then/
s/^      if booked then$/      if false then/
