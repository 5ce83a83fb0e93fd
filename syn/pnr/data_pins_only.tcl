# Recovery and removal checks stay off until the reset nets are buffered after placement.
set ::sta_recovery_removal_checks_enabled 0
