# Pass results read as soon as the busy bits of STATUS clear
DV_TESTS += busy_results
