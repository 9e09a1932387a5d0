# model: dv/murphi/sbk_msg.m
# expect: order:
# a reject removes only the rejected request and leaves the younger ones of its queue in the pipeline
/^procedure kill/,/^end;/s/if pipe\[i\]\.valid & pipe\[i\]\.source != s then/if pipe[i].valid \& (pipe[i].source != s | i > 0) then/
