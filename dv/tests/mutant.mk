# Tests that kill mutant rows the other tests let survive. The pass of a cut picture whose
# decision a played leader holds back
DV_TESTS += mutant_late_pass
# The statistics of a picture measured after its writes are acknowledged
DV_TESTS += mutant_stats_late
# The estimation of a cut picture whose decision a played leader holds back, and an apply
# that finds no pending set. The chain tests reach the same faults at four times the cost.
DV_TESTS += mutant_late_estimate mutant_stray_apply
