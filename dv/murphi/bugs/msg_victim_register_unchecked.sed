# model: dv/murphi/sbk_msg.m
# expect: deadlock
# DR-10: a reservation needs only a free entry, so a second victim overwrites the victim register
s/^  return !victim_register\.valid & exists e: entry_t do eb\[e\]\.state = E_FREE end;$/  return exists e: entry_t do eb[e].state = E_FREE end;/
