# Film with the output held by m_vid_tready, and sequences that end in locked film
DV_TESTS += film_hold film_seq_end

# film_hold took 73 CPU seconds on a loaded machine, more than a CI share. film_seq_end took 30.
DV_REGRESS += film_hold
