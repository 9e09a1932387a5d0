# model: dv/murphi/sbk_msg.m
# expect: data:
# a write with an empty mask goes downstream even though an MSHR holds its line
s/^  if line_held(r\.line) then$/  if line_held(r.line) \& !(r.kind = REQ_WRITE \& mask_empty(p)) then/
