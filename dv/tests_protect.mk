# Top-level tests of protection switching, registered with the top_test
# macro of dv/tests.mk.

# DIRECTED CASES
# The decision rules, one case each, with the command before the first strobe
# and the late refusals in force_late
TOP_TESTS += \
  protect_short_fault \
  protect_short_fault_small \
  protect_both_faulted \
  protect_both_faulted_small \
  protect_auto_disabled \
  protect_auto_disabled_small \
  protect_force_active_port \
  protect_force_active_port_small \
  protect_force_replaced \
  protect_force_replaced_small \
  protect_recover \
  protect_recover_small \
  protect_force_late \
  protect_force_late_small

$(eval $(call top_test,protect_short_fault,default,protect_rules,1,variant=0))
$(eval $(call top_test,protect_short_fault_small,small,protect_rules,1,variant=0))
$(eval $(call top_test,protect_both_faulted,default,protect_rules,1,variant=1))
$(eval $(call top_test,protect_both_faulted_small,small,protect_rules,1,variant=1))
$(eval $(call top_test,protect_auto_disabled,default,protect_rules,1,variant=2))
$(eval $(call top_test,protect_auto_disabled_small,small,protect_rules,1,variant=2))
$(eval $(call top_test,protect_force_active_port,default,protect_rules,1,variant=3))
$(eval $(call top_test,protect_force_active_port_small,small,protect_rules,1,variant=3))
$(eval $(call top_test,protect_force_replaced,default,protect_rules,1,variant=4))
$(eval $(call top_test,protect_force_replaced_small,small,protect_rules,1,variant=4))
$(eval $(call top_test,protect_recover,default,protect_rules,1,variant=5))
$(eval $(call top_test,protect_recover_small,small,protect_rules,1,variant=5))
$(eval $(call top_test,protect_force_late,default,protect_rules,1,variant=6))
$(eval $(call top_test,protect_force_late_small,small,protect_rules,1,variant=6))

# Switches meeting commits. The commit with a move, a deactivation and a new
# FL needs fronthaul entries on three ONUs and a second wavelength, which no
# small build has. The tuning check needs a move, so it runs on the small
# four-wavelength build and not on the small build.
TOP_TESTS += \
  protect_commit_after_switch \
  protect_commit_after_switch_small \
  protect_resync_pending \
  protect_resync_pending_small \
  protect_switch_with_commit \
  protect_unranged_onu \
  protect_unranged_onu_small \
  protect_tuning_unranged \
  protect_tuning_unranged_small4

$(eval $(call top_test,protect_commit_after_switch,default,protect_commit,1,variant=0))
$(eval $(call top_test,protect_commit_after_switch_small,small,protect_commit,1,variant=0))
$(eval $(call top_test,protect_resync_pending,default,protect_commit,1,variant=1))
$(eval $(call top_test,protect_resync_pending_small,small,protect_commit,1,variant=1))
$(eval $(call top_test,protect_switch_with_commit,default,protect_commit,1,variant=2))
$(eval $(call top_test,protect_unranged_onu,default,protect_commit,1,variant=3))
$(eval $(call top_test,protect_unranged_onu_small,small,protect_commit,1,variant=3))
$(eval $(call top_test,protect_tuning_unranged,default,protect_commit,1,variant=4))
$(eval $(call top_test,protect_tuning_unranged_small4,small4,protect_commit,1,variant=4))

# Advance reports, status reports and outcomes across switches
TOP_TESTS += \
  protect_new_port_reports \
  protect_new_port_reports_small \
  protect_wrong_port \
  protect_wrong_port_small \
  protect_switch_back \
  protect_switch_back_small

$(eval $(call top_test,protect_new_port_reports,default,protect_messages,1,variant=0))
$(eval $(call top_test,protect_new_port_reports_small,small,protect_messages,1,variant=0))
$(eval $(call top_test,protect_wrong_port,default,protect_messages,1,variant=1))
$(eval $(call top_test,protect_wrong_port_small,small,protect_messages,1,variant=1))
$(eval $(call top_test,protect_switch_back,default,protect_messages,1,variant=2))
$(eval $(call top_test,protect_switch_back_small,small,protect_messages,1,variant=2))

# A miss at the switch frame and builds that run past their strobe need a
# full bank over the 512 slots of the default build to outlast
# MIN_STROBE_SPACING, as in deadline_miss; with one slot the small build's
# builds are too short to be sure of it. Resets in mid-switch run on both.
TOP_TESTS += \
  protect_miss_at_switch \
  protect_slow_build \
  protect_slow_build_auto \
  protect_reset \
  protect_reset_small

$(eval $(call top_test,protect_miss_at_switch,default,protect_timing,1,variant=0))
$(eval $(call top_test,protect_slow_build,default,protect_timing,1,variant=1))
$(eval $(call top_test,protect_slow_build_auto,default,protect_timing,1,variant=2))
$(eval $(call top_test,protect_reset,default,protect_timing,1,variant=3))
$(eval $(call top_test,protect_reset_small,small,protect_timing,1,variant=3))
