# Film ended by a chain break at the minimum rings
DV_TESTS += film_break_hold
