# The bit of an upstream reset record held over a restart while a set that leaves stripe mode
# is pending, at the ports of one instance
DV_TESTS += link_reset_bit_restart
# Settles of the leader's reset record in the cycle of an upstream record, and a held apply
# met by the leader's reset around a start of picture or while it waits for its buffers
DV_TESTS += link_settle_cycle link_apply_reset link_apply_reset_grant
# A flagged chain record of a former leader before, at and after the apply that leaves stripe
# mode
DV_TESTS += link_leave_flag_at_apply
# Chain sums that saturate
DV_TESTS += link_stats_saturate
