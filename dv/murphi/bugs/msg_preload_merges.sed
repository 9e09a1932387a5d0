# model: build/murphi/sbk_msg_wide.m
# expect: lock:
# a preload that finds its line held by an MSHR merges into it instead of waiting
/^  -- preload: a line held by an MSHR waits/,/^  end;/s/^    reject(ENGINE, BLOCK_LINE, l);$/    mshr[held_by(l)].preload := true; finish_engine();/
