# the class select is read only when a read is logged, so it is left unmatched
[match lrp_regs_ecc]
gold-nomatch log_class
