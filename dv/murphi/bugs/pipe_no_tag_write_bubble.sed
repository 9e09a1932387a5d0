# model: dv/murphi/sbk_pipe.m
# expect: copy:
# the arbiter issues into A in the cycle of a tag write, so the one-port tag RAM read returns the old row
s/^    if issue\.kind != ISSUE_NONE & !tag_write then$/    if issue.kind != ISSUE_NONE then/
