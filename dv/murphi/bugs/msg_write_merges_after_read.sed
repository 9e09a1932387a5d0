# model: dv/murphi/sbk_msg.m
# expect: data:
# a write merges into an entry that already holds a read target
/^      if mshr\[m\]\.has_read then$/{N;/reject(p, BLOCK_LINE, r\.line);/s/if mshr\[m\]\.has_read then/if false then/;}
