# model: dv/murphi/sbk_pipe.m
# expect: order:
# a request of the rejected queue that enters A in the reject cycle is not killed
s/^        if rejected & rejected_source = SRC_PORT & rejected_port = issue\.port then$/        if false then/
