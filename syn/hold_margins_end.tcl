# Constraints' own hold uncertainty again after the repair of global route
clear_hold_margins
