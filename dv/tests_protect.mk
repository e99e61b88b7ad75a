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

# FRONTHAUL WAIT AFTER A SWITCH TO LARGER DELAYS, UNDER LOAD
# After every strobe n each entry reports three bursts for frame
# n + LOOKAHEAD, with their data in the last 2,000 words of that frame, and
# every regrant bound is 0xFFFFFF. On the small builds one slot sits just past
# the overhead and every delay rises by 2,000 to 3,000 words at a forced
# switch. The default build has eight slots per entry and EQD1 drawn up to
# 5,000 words. The wait is measured over 31 frames from S + LOOKAHEAD on the
# small builds and over 10 on the default build. By name only: the automatic
# switch on four seeds, and the forced switch with no delay rising, which
# must meet the target.
TOP_TESTS += \
  protect_wait_load \
  protect_wait_load_small \
  protect_wait_load_small4

# Every build misses the 99.9% fronthaul wait from S + LOOKAHEAD, although
# every list matches the model. Reports for the frames before S + LOOKAHEAD
# were converted with the old port's delays, so their data reaches the OLT
# after the grant it was binned into, and the ONU sends it in later grants
# ahead of the data those grants were sized for. The specification has no
# rule for those reports yet, and the target stays as it is.
KNOWN_FAILING += \
  protect_wait_load \
  protect_wait_load_small \
  protect_wait_load_small4 \
  protect_wait_load_automatic

$(eval $(call top_test,protect_wait_load,default,protect_wait_load,1,variant=0))
$(eval $(call top_test,protect_wait_load_small,small,protect_wait_load,1,variant=0))
$(eval $(call top_test,protect_wait_load_small4,small4,protect_wait_load,1,variant=0))
$(eval $(call top_test,protect_wait_load_automatic,default,protect_wait_load,1 2 3 4,variant=1))
$(eval $(call top_test,protect_wait_load_no_rise,default,protect_wait_load,1 2 3 4,variant=2))
$(eval $(call top_test,protect_wait_load_no_rise_small,small,protect_wait_load,1 2 3 4,variant=2))

LONG_TESTS += \
  protect_wait_load_automatic \
  protect_wait_load_no_rise \
  protect_wait_load_no_rise_small

# Under make coverage the small builds' runs measure 10 frames. The misses
# lie in the first measured frames, so the shorter runs reach them too.
protect_wait_load_small_COVERAGE_PLUSARGS := frames=10
protect_wait_load_small4_COVERAGE_PLUSARGS := frames=10
