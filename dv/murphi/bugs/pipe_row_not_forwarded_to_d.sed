# model: dv/murphi/sbk_pipe.m
# expect: copy:
# the row moving from C to D misses the tag write made at D in that cycle
/^    forward_row(c_stage, row_at_start);$/d
