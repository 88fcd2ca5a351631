# ERR_STATUS.LINK of an instance reset alone in the chain
DV_TESTS += link_reset_err
DV_CHAIN_TESTS += link_reset_err
