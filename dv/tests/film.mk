# Film processing at the top level: weave, repeat skip, display-time phase and the passes
DV_TESTS += film_convert film_relock film_passes
DV_KNOWN_ISSUES +=
