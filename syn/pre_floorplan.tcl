# Sourced by the flow at the start of the floorplan stage (PRE_FLOORPLAN_TCL, syn/config.mk).
# The reset nets are not buffered before placement, so the recovery and removal checks through
# them are meaningless there and the floorplan's setup repair would spend its effort on them:
# that stage times data pins only. The place stage buffers the reset trees, and every later
# stage and report (syn/syn.mk) checks recovery and removal again.
sta::set_recovery_removal_checks_enabled 0
