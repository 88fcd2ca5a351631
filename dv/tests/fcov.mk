# Tests written for bins of the functional coverage in dv/cov
DV_TESTS += fcov_outstanding fcov_refusals fcov_film_frames fcov_partner_err fcov_parity_break \
  fcov_proc_abort fcov_film_restart fcov_min_rings

# fcov_min_rings: picture 5 is given P buffers 5 and then 6 while no D buffer is free, hands
# each back unwritten and is written into buffer 7. Buffers allows this, but the buffer check
# sees only writes and fails at the take of buffer 7, because 5 and 6 were never written.
DV_KNOWN_ISSUES += fcov_min_rings
