# The leader's reset record while an instance in the middle of the chain leaves stripe mode,
# at the ports of that instance
DV_TESTS += link_settle_sop link_settle_sop_bare link_settle_sop_apply link_settle_full \
  link_settle_upstream link_settle_mode_left
# A reset record in the cycle of the D buffer of the next picture or a few cycles later leaves
# that picture without a decision or a record, and the instance stops
DV_KNOWN_ISSUES += link_settle_sop link_settle_sop_bare link_settle_sop_apply
