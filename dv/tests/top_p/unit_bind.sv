// Unit checkers of the motion stages
bind jv_fme jv_fme_chk u_fme_chk (.*);
bind jv_busy jv_busy_chk u_busy_chk (.*);
