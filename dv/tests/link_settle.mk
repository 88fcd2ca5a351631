# The leader's reset record while an instance in the middle of the chain leaves stripe mode,
# at the ports of that instance
DV_TESTS += link_settle_sop link_settle_sop_bare link_settle_sop_apply link_settle_full \
  link_settle_upstream link_settle_mode_left
