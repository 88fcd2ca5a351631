# Cadence lock, edited film, scene cuts with their ramp and the output delay at the top level
DV_TESTS += film_lock film_edit cut_ramp cut_film output_delay
DV_KNOWN_ISSUES +=

# film_lock, film_edit and cut_film simulate 100,000 to 180,000 cycles each. At the 360 cycles
# per second seen on a loaded machine that is close to the default limit of 900 seconds.
dv-run-film_lock film_lock dv-run-film_edit film_edit dv-run-cut_film cut_film: DV_TIMEOUT := 1500
