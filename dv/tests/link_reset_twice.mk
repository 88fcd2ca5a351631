# One instance of a chain of four reset twice while stripe mode is left
DV_TESTS += link_leader_reset_twice link_follower_reset_twice
DV_CHAIN_TESTS += link_leader_reset_twice link_follower_reset_twice
