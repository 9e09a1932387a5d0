# model: dv/murphi/sbk_msg.m
# expect: deadlock
# expect: message: forwarded data for another line
# an entry is freed when its B returns even though an MSHR still waits to forward from it
/rule "B return"/,/^  end;/s/^    if forward_waiters(e) then$/    if false then/
