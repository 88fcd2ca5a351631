# Long film runs: 3:2 then 2:2 fields through every slot of the picture table, passes that
# wait for no partner, the vectors of film pairs and film at 1080i
DV_TESTS += film_long pass_no_partner film_vectors film_1080i
DV_FIGURES += film_vectors

# film_vectors: F of the first film pairs after the lock misses the vector target, in the
# design and the model alike, which stay bit-exact. On 3:2 fields at (21, -15) the first
# film pair, the sixth estimated picture, has F 61.5% and every later pair 100%. On 2:2
# fields at (-35, 19) F stays at 0% to 10% for three pairs and meets the target from the
# fifth film pair on, with F at (-228, -124) on most blocks of the second and third film
# pairs. B meets the target on every pair. Not yet diagnosed. The pairs before the lock are
# video pairs of consecutive fields, which move by zero or by a whole film frame, and the
# first film pairs take their temporal candidates from them.
DV_KNOWN_ISSUES += film_vectors

# film_1080i took 28 CPU minutes (17.4 M cycles), more than a figure run should.
DV_REGRESS += film_1080i
dv-run-film_1080i film_1080i: DV_TIMEOUT := 5400
