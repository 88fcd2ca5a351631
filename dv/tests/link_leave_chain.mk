# Four instances leaving stripe mode with the leader reset at a start of picture of one of
# them, and one instance reset twice
DV_TESTS += link_leader_reset_sop link_leader_reset_twice link_follower_reset_twice \
  link_follower_reset_across
DV_CHAIN_TESTS += link_leader_reset_sop link_leader_reset_twice link_follower_reset_twice \
  link_follower_reset_across
