# model: dv/murphi/sbk_msg.m
# expect: data:
# a lookup takes the oldest buffer entry for the line instead of the newest
/^function newest_entry/,/^end;/s/elsif eb\[e\]\.age < eb\[best\]\.age then/elsif eb[e].age > eb[best].age then/
