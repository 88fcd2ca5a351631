# Tests written for bins of the functional coverage in dv/cov
DV_TESTS += fcov_outstanding fcov_refusals fcov_film_frames fcov_partner_err fcov_parity_break \
  fcov_proc_abort fcov_film_restart fcov_min_rings
