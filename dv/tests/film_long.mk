# Long film runs: 3:2 then 2:2 fields through every slot of the picture table, passes that
# wait for no partner, the vectors of film pairs and film at 1080i
DV_TESTS += film_long pass_no_partner film_vectors film_1080i
DV_FIGURES += film_vectors

# film_1080i took 28 CPU minutes (17.4 M cycles), more than a figure run should.
DV_REGRESS += film_1080i
dv-run-film_1080i film_1080i: DV_TIMEOUT := 5400
