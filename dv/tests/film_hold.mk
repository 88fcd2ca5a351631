# Film with the output held by m_vid_tready, and sequences that end in locked film
DV_TESTS += film_hold film_seq_end
