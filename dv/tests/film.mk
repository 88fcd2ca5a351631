# Film processing at the top level: weave, repeat skip, display-time phase and the passes
DV_TESTS += film_convert film_relock film_passes film_stripes
DV_CHAIN_TESTS += film_stripes
dv-run-film_stripes film_stripes: DV_TIMEOUT := 3600
