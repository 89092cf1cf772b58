# recovery and removal checks wait for the buffered reset tree after placement
set sta_recovery_removal_checks_enabled 0
