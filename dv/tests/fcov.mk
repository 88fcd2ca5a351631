# Tests written for bins of the functional coverage in dv/cov
DV_TESTS += fcov_outstanding fcov_refusals fcov_film_frames fcov_partner_err fcov_parity_break \
  fcov_proc_abort fcov_film_restart fcov_min_rings

# fcov_min_rings: after P buffers 0 to 4 the capture writes picture 5 into P buffer 7, then 6
# and 5, while buffers 5 and 6 have not been given since the ring load. The buffer check
# fails at that take, because Buffers gives the first free buffer after the last one given.
DV_KNOWN_ISSUES += fcov_min_rings
