# model: dv/murphi/sbk_msg.m
# expect: data:
# buffer entries for one line go downstream in any order and together
/^function older_pending/,/^end;/s/& eb\[o\]\.line = eb\[e\]\.line & eb\[o\]\.age > eb\[e\]\.age/\& false/
