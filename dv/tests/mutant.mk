# Tests that kill mutant rows the other tests let survive. The pass of a cut picture whose
# decision a played leader holds back
DV_TESTS += mutant_late_pass
# The statistics of a picture measured after its writes are acknowledged
DV_TESTS += mutant_stats_late
