# model: dv/murphi/sbk_pipe.m
# expect: deadlock
# DR-10: a pass checks the victim register for data only, so a victim still on its way from E is overwritten
s/^  return victim_register\.state = VR_EMPTY & exists e: entry_t do eb\[e\]\.state = E_FREE end;$/  return victim_register.state != VR_FULL \& exists e: entry_t do eb[e].state = E_FREE end;/
