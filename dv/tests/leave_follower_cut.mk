# A scene cut two pictures after m in the chain, while the former followers still send the
# records of the pictures they captured in stripe mode
DV_TESTS += leave_follower_cut
DV_CHAIN_TESTS += leave_follower_cut
