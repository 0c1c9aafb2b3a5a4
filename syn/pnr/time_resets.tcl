# From clock tree synthesis on the reset net is buffered, so its exception goes
# and the recovery and removal checks at the reset pins are timed.
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -to [get_pins -hierarchical */RESET_B]
