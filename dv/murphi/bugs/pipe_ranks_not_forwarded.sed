# model: build/murphi/sbk_pipe_wide.m
# expect: lru:
# the state RAM read at A misses the ranks written at D in the same cycle
s/^      entering\.row\.rank := tags\.rank;$/      entering.row.rank := row_at_start.rank;/
