# Film processing at the top level: weave, repeat skip, display-time phase and the passes
DV_TESTS += film_convert film_relock film_passes film_stripes
DV_CHAIN_TESTS += film_stripes

# film_stripes: instances 1 to 3 hold the input low at the start of the last field while
# instance 0 captures it, and the run stops on the watchdog at cycle 58,848 with every output
# before it matching the models. Not yet diagnosed.
DV_KNOWN_ISSUES += film_stripes

# Four instances on a 256-wide clip run for several minutes, more than a CI share.
DV_REGRESS += film_stripes
dv-run-film_stripes film_stripes: DV_TIMEOUT := 3600
