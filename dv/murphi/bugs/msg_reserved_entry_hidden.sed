# model: dv/murphi/sbk_msg.m
# expect: data:
# DR-2: a reserved eviction buffer entry takes no part in lookups until its data arrives
/^function eb_match/,/^end;/s/eb\[e\]\.state != E_FREE & eb\[e\]\.line = l/eb[e].state != E_FREE \& eb[e].state != E_RESERVED \& eb[e].line = l/
/^function newest_entry/,/^end;/s/eb\[e\]\.state != E_FREE & eb\[e\]\.line = l/eb[e].state != E_FREE \& eb[e].state != E_RESERVED \& eb[e].line = l/
