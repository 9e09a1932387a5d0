# model: dv/murphi/sbk_msg.m
# expect: data:
# a miss behind a partial buffer entry sends its fill read at once instead of after that entry's B
s/^      mshr\[m\]\.state := M_WAIT_B;$/      send_ar(m);/
