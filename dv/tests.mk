# Top-level tests on the default build and, as NAME_small, on the small build.
# random_long is the 2,000-frame run; +frames=N changes its length.
#
# Every test file dv/tests/test_<file>.sv holds the module test_<file>, whose
# initial block runs only under +test=<file>. The test files that the tests of
# a build name are compiled together, so each build has one model in each
# simulator (top_<build>): Verilator builds one binary, the simulator keeps one
# compiled model in its cache, and the test, its variant, frame count and
# watchdog are chosen at run time. A build compiles no test file that none of
# its tests names.

TOP_TB_FILES = dv/models/models.f $(sort $(wildcard dv/checkers/*.sv)) dv/tb/tb.f
TOP_TEST_FILES = $(sort $(wildcard dv/tests/test_*.sv))
TOP_TEST_MODULES = $(basename $(notdir $(TOP_TEST_FILES)))

# $(call top_build,build)
# top_<build>_TESTS gathers the test files of the build from top_test, and
# TOP_TESTS_<build> its tests, longest build first in make test and coverage.
define top_build
top_$(1)_TESTS :=
TOP_TESTS_$(1) :=
top_$(1)_TOP = tb_dsc_top $$(basename $$(notdir $$(sort $$(top_$(1)_TESTS))))
top_$(1)_BUILD_FLAGS = $$(VSIM_OPT_BUILD_FLAGS)
top_$(1)_MAKE_FLAGS = $$(VSIM_OPT_MAKE_FLAGS)
top_$(1)_FILES = rtl/build_$(1).f $$(TOP_TB_FILES) $$(sort $$(top_$(1)_TESTS))
endef

$(foreach b,$(BUILDS),$(eval $(call top_build,$(b))))

# $(call top_test,name,build,test file,seeds,plusargs)
# Every test of a build names all test modules of the build as tops, so that
# the runs of a build share one compiled model; +test=<file> picks the test.
# NAME_GLS_TOP is the test's own module alone, for the netlist run.
define top_test
top_$(2)_TESTS += dv/tests/test_$(3).sv
TOP_TESTS_$(2) += $(1)
$(1)_TOP = $$(top_$(2)_TOP)
$(1)_GLS_TOP := tb_dsc_top test_$(3)
$(1)_FILES = $$(top_$(2)_FILES)
$(1)_BINARY := top_$(2)
$(1)_SEEDS := $(4)
$(1)_PLUSARGS := test=$(3) $(5)
endef

TOP_TESTS += \
  fronthaul_path \
  fronthaul_path_small \
  fronthaul_path_one \
  radio_slot_boundary \
  radio_slot_boundary_wide \
  radio_slot_boundary_small \
  late_report \
  late_report_small \
  frame_edges \
  frame_edges_small \
  commit_in_flight \
  commit_in_flight_small \
  pinned_collision \
  pinned_collision_small \
  resync \
  resync_small \
  deadline_miss \
  onu_deactivate \
  onu_deactivate_small \
  slot_forwarding \
  slot_forwarding_small \
  reset \
  reset_small \
  input_errors \
  input_errors_small \
  random_traffic \
  random_traffic_small \
  record_deadline \
  fronthaul_wait \
  fronthaul_wait_small \
  ledger_regrant \
  ledger_regrant_small \
  best_effort_fill \
  best_effort_fill_small \
  upstream_efficiency \
  upstream_efficiency_small \
  upstream_efficiency_small_half \
  wavelength_moves \
  wavelength_moves_small4 \
  entry_reassign \
  entry_reassign_small \
  resync_commit \
  resync_commit_small \
  ledger_slot_credit \
  miss_backlog \
  record_deadline_full \
  reset_pulse \
  reset_pulse_small \
  fronthaul_path_random_state \
  reset_random_state \
  random_traffic_small_random_state \
  worst_case_build \
  outcome_drops \
  outcome_drops_small \
  outcome_timeout_resync \
  outcome_timeout_resync_small \
  ledger_queue_peak

$(eval $(call top_test,fronthaul_path,default,fronthaul_path,1,))
$(eval $(call top_test,fronthaul_path_small,small,fronthaul_path,1,))
$(eval $(call top_test,fronthaul_path_one,default,fronthaul_path,2,variant=1))
$(eval $(call top_test,radio_slot_boundary,default,radio_slot_boundary,1,variant=0))
$(eval $(call top_test,radio_slot_boundary_wide,default,radio_slot_boundary,1,variant=1))
$(eval $(call top_test,radio_slot_boundary_small,small,radio_slot_boundary,1,variant=1))
$(eval $(call top_test,late_report,default,late_report,1,))
$(eval $(call top_test,late_report_small,small,late_report,1,))
$(eval $(call top_test,frame_edges,default,frame_edges,1,))
$(eval $(call top_test,frame_edges_small,small,frame_edges,1,))
$(eval $(call top_test,commit_in_flight,default,commit_in_flight,1,))
$(eval $(call top_test,commit_in_flight_small,small,commit_in_flight,1,))
$(eval $(call top_test,pinned_collision,default,pinned_collision,1,))
$(eval $(call top_test,pinned_collision_small,small,pinned_collision,1,))
$(eval $(call top_test,resync,default,resync,1,))
$(eval $(call top_test,resync_small,small,resync,1,))
$(eval $(call top_test,deadline_miss,default,deadline_miss,1,))
$(eval $(call top_test,onu_deactivate,default,onu_deactivate,1,))
$(eval $(call top_test,onu_deactivate_small,small,onu_deactivate,1,))
$(eval $(call top_test,slot_forwarding,default,slot_forwarding,1,))
$(eval $(call top_test,slot_forwarding_small,small,slot_forwarding,1,))
$(eval $(call top_test,reset,default,reset,1,))
$(eval $(call top_test,reset_small,small,reset,1,))
$(eval $(call top_test,input_errors,default,input_errors,1,))
$(eval $(call top_test,input_errors_small,small,input_errors,1,))
$(eval $(call top_test,random_traffic,default,random_traffic,1 2,))
$(eval $(call top_test,random_traffic_small,small,random_traffic,1 2,))
$(eval $(call top_test,record_deadline,default,record_deadline,1,))
$(eval $(call top_test,fronthaul_wait,default,fronthaul_wait,1,))
$(eval $(call top_test,fronthaul_wait_small,small,fronthaul_wait,1,))
$(eval $(call top_test,ledger_regrant,default,ledger_regrant,1,))
$(eval $(call top_test,ledger_regrant_small,small,ledger_regrant,1,))
$(eval $(call top_test,best_effort_fill,default,best_effort_fill,1,))
$(eval $(call top_test,best_effort_fill_small,small,best_effort_fill,1,))
$(eval $(call top_test,upstream_efficiency,default,upstream_efficiency,1,))
$(eval $(call top_test,upstream_efficiency_small,small,upstream_efficiency,1,))
$(eval $(call top_test,upstream_efficiency_small_half,small,upstream_efficiency,1,variant=1))
$(eval $(call top_test,wavelength_moves,default,wavelength_moves,1,))
$(eval $(call top_test,wavelength_moves_small4,small4,wavelength_moves,1,))
$(eval $(call top_test,entry_reassign,default,entry_reassign,1,))
$(eval $(call top_test,entry_reassign_small,small,entry_reassign,1,))
$(eval $(call top_test,resync_commit,default,resync_commit,1,))
$(eval $(call top_test,resync_commit_small,small,resync_commit,1,))

# The small build has one slot per frame, so no slot's outcome can be
# credited against another slot's bytes.
$(eval $(call top_test,ledger_slot_credit,default,ledger_slot_credit,1,))

# A miss is forced by a strobe at MIN_STROBE_SPACING with deadline 0 after a
# full bank. The specification's lower bound of that build, R + S cycles, stays
# below the spacing (1,024 + 512 in the default build), so the test follows the
# block and fails if no miss happens. The small build (1,024 + 1) is not run.
$(eval $(call top_test,miss_backlog,default,miss_backlog,1,))

# Pinned and best-effort records up to MAX_RECORDS; the small build's one
# pinned grant leaves the count to the fill alone.
$(eval $(call top_test,record_deadline_full,default,record_deadline_full,1,))

# A reset of one cycle after the walk, between frames and in mid-list.
$(eval $(call top_test,reset_pulse,default,reset_pulse,1,))
$(eval $(call top_test,reset_pulse_small,small,reset_pulse,1,))

# The block starts from a random two-state value in every flop and RAM bit
# instead of unknown, so nothing may rely on initial values.
$(eval $(call top_test,fronthaul_path_random_state,default,fronthaul_path,4,))
$(eval $(call top_test,reset_random_state,small,reset,7,))
$(eval $(call top_test,random_traffic_small_random_state,small,random_traffic,6,))
fronthaul_path_random_state_RANDOM_INIT := dsc_top
reset_random_state_RANDOM_INIT := dsc_top
random_traffic_small_random_state_RANDOM_INIT := dsc_top

# A full bank, every one of the 512 pinned items colliding and a fill to
# MAX_RECORDS in every build; the build is timed against BUILD_BOUND and the
# list against the record deadline target.
$(eval $(call top_test,worst_case_build,default,worst_case_build,1,))

# Duplicate, stale, unknown and timed-out outcomes on entry 0, whose fixed
# words give it a grant in every frame
$(eval $(call top_test,outcome_drops,default,outcome_drops,1,))
$(eval $(call top_test,outcome_drops_small,small,outcome_drops,1,))

# Entry 0's frame f closed by the timeout, then outcomes of f at the closing
# strobe, at the next one and after a resync back to f - 1
$(eval $(call top_test,outcome_timeout_resync,default,outcome_drops,1,variant=1))
$(eval $(call top_test,outcome_timeout_resync_small,small,outcome_drops,1,variant=1))

# Every slot of all 32 entries granted in every frame with the framer always
# ready, the fastest stream of sent records; prints the peak occupancy of the
# ledger's event queue
$(eval $(call top_test,ledger_queue_peak,default,ledger_queue_peak,1,))

# Strobes at the usual spacing while the framer holds TREADY low from the
# first beat of a list: four, eight and five normal ones, three followed by a
# resync back to the held list's frame, and a resync among them. The
# five-strobe case, in which the strobe after the hold misses, runs on the
# small build only. The traffic runs keep reports coming during the hold, so
# that the builds discarded for want of a buffer hold bytes.
TOP_TESTS += \
  held_strobes_four \
  held_strobes_four_small \
  held_strobes_eight \
  held_strobes_eight_small \
  held_strobes_five_small \
  held_strobes_resync \
  held_strobes_resync_small \
  held_strobes_five_traffic_small \
  held_strobes_four_traffic \
  held_strobes_resync_mid \
  held_strobes_resync_mid_small

$(eval $(call top_test,held_strobes_four,default,held_strobes,1,variant=0))
$(eval $(call top_test,held_strobes_four_small,small,held_strobes,1,variant=0))
$(eval $(call top_test,held_strobes_eight,default,held_strobes,1,variant=1))
$(eval $(call top_test,held_strobes_eight_small,small,held_strobes,1,variant=1))
$(eval $(call top_test,held_strobes_five_small,small,held_strobes,1,variant=3))
$(eval $(call top_test,held_strobes_resync,default,held_strobes,1,variant=2))
$(eval $(call top_test,held_strobes_resync_small,small,held_strobes,1,variant=2))
$(eval $(call top_test,held_strobes_five_traffic_small,small,held_strobes,1,variant=4))
$(eval $(call top_test,held_strobes_four_traffic,default,held_strobes,1,variant=5))
$(eval $(call top_test,held_strobes_resync_mid,default,held_strobes,1,variant=6))
$(eval $(call top_test,held_strobes_resync_mid_small,small,held_strobes,1,variant=6))

# A held list released at every cycle from 24 before the next strobe to 2
# after it, with a strobe waiting behind it and reports in flight, so that the
# waiting strobe's list is chosen around that strobe. The default build runs
# the last 11 of those cycles.
TOP_TESTS += \
  release_near_strobe_small \
  release_near_strobe

$(eval $(call top_test,release_near_strobe_small,small,release_near_strobe,1 2,variant=0))
$(eval $(call top_test,release_near_strobe,default,release_near_strobe,1,variant=1))

$(eval $(call top_test,random_long,default,random_traffic,3,frames=2000 watchdog=60000000))

# SHORTER COVERAGE RUNS
# make coverage runs the random tests of the small builds on their first
# seed and for fewer frames. Each run still makes at least one commit in
# flight, and the moving variants still fail if no ONU moved. make test keeps
# the full lengths.
random_traffic_small_COVERAGE_SEEDS := 1
random_traffic_small_COVERAGE_PLUSARGS := frames=30
random_traffic_small_random_state_COVERAGE_PLUSARGS := frames=20
wavelength_random_small4_COVERAGE_PLUSARGS := frames=24
wavelength_random_moves_small4_COVERAGE_PLUSARGS := frames=24

# The wait figure is taken over 30 frames in make test and over 10 under
# coverage, which still checks the 99.9% share.
fronthaul_wait_small_COVERAGE_PLUSARGS := frames=10
wavelength_wait_small4_COVERAGE_PLUSARGS := frames=10

# Switches and carries at the ports. Every table changed in one commit with
# the window full, and a commit for every frame at the earliest frame the
# PASSED check allows; a regrant bound changed under a large backlog, checked
# on slot 0 of the switch frame and the frame before; time of day and frame
# starts either side of a carry of the low 32 bits, and a 64-bit wrap with
# the frame count passing 2**16; statistics and counters updated back to
# back on one Alloc-ID, past 2**32 words.
TOP_TESTS += \
  commit_every_table \
  commit_every_table_small \
  commit_every_frame \
  commit_every_frame_small \
  regrant_bound_switch \
  regrant_bound_switch_small \
  tod_carry \
  tod_carry_small \
  tod_carry_wrap \
  statistics_back_to_back \
  statistics_back_to_back_small

$(eval $(call top_test,commit_every_table,default,commit_every_table,1,variant=0))
$(eval $(call top_test,commit_every_table_small,small,commit_every_table,1,variant=0))
$(eval $(call top_test,commit_every_frame,default,commit_every_table,2,variant=1))
$(eval $(call top_test,commit_every_frame_small,small,commit_every_table,2,variant=1))
$(eval $(call top_test,regrant_bound_switch,default,regrant_bound_switch,1,))
$(eval $(call top_test,regrant_bound_switch_small,small,regrant_bound_switch,1,))
$(eval $(call top_test,tod_carry,default,tod_carry,1,variant=0))
$(eval $(call top_test,tod_carry_small,small,tod_carry,1,variant=0))
$(eval $(call top_test,tod_carry_wrap,default,tod_carry,2,variant=1))
$(eval $(call top_test,statistics_back_to_back,default,statistics_back_to_back,1,))
$(eval $(call top_test,statistics_back_to_back_small,small,statistics_back_to_back,1,))

# A COMMIT write set up at each cycle around the strobe that starts a build,
# from one that completes just before the strobe to several set up after the
# advance hold has shown the build started. Counter, ledger, histogram and
# statistics words read back to back under traffic, each within the bounds
# that the messages accepted before and during the read allow, then exactly
# once quiet. The small build reaches both cases, so the default build does
# not run them.
TOP_TESTS += \
  commit_at_build_start_small \
  counter_reads_in_flight_small

$(eval $(call top_test,commit_at_build_start_small,small,commit_at_build_start,1,))
$(eval $(call top_test,counter_reads_in_flight_small,small,counter_reads_in_flight,1,))

# A FORCE write for the frame of the next build, set up at each cycle around
# the strobe that starts that build, as the COMMIT writes above. The default
# build's run finds the same boundary and runs by name only.
TOP_TESTS += force_at_build_start_small
LONG_TESTS += force_at_build_start
$(eval $(call top_test,force_at_build_start_small,small,commit_at_build_start,1,variant=1))
$(eval $(call top_test,force_at_build_start,default,commit_at_build_start,1,variant=1))

# FOUR WAVELENGTHS
# The targets with the ONUs spread over the wavelengths and no ONU moving,
# and random runs with moves committed in flight
TOP_TESTS += \
  wavelength_random \
  wavelength_random_small4 \
  wavelength_random_moves \
  wavelength_random_moves_small4 \
  wavelength_wait \
  wavelength_wait_small4 \
  wavelength_efficiency \
  wavelength_efficiency_unassured \
  wavelength_deadline \
  wavelength_build

$(eval $(call top_test,wavelength_random,default,wavelength_random,1,))
$(eval $(call top_test,wavelength_random_small4,small4,wavelength_random,1,))
$(eval $(call top_test,wavelength_random_moves,default,wavelength_random,2,variant=1))
$(eval $(call top_test,wavelength_random_moves_small4,small4,wavelength_random,2,variant=1))
$(eval $(call top_test,wavelength_random_moves_long,default,wavelength_random,3,variant=1 frames=2000 watchdog=60000000))
$(eval $(call top_test,wavelength_wait,default,wavelength_wait,1,))
$(eval $(call top_test,wavelength_wait_small4,small4,wavelength_wait,1,))
$(eval $(call top_test,wavelength_efficiency,default,wavelength_efficiency,1,))
$(eval $(call top_test,wavelength_efficiency_unassured,default,wavelength_efficiency,1,variant=1))
$(eval $(call top_test,wavelength_deadline,default,wavelength_deadline,1,))
$(eval $(call top_test,wavelength_build,default,wavelength_build,1,))

# Moves of ONU 0, one case each. The small four-wavelength build, with one
# slot mid-frame, runs five of them to keep CI short. The repeat needs a full
# bank over every slot of the default build to miss, and the collision, wait
# and slow-list cases need more entries or slots.
TOP_TESTS += \
  move_old_burst_at_fl \
  move_tune_full_frame \
  move_slot_across_blackout \
  move_slot_across_blackout_small4 \
  move_after_repeat \
  move_after_resync \
  move_back \
  move_back_small4 \
  move_delay_rise \
  move_delay_rise_small4 \
  move_frame_length \
  move_frame_length_small4 \
  move_reactivate \
  move_reactivate_small4 \
  move_deactivate \
  move_collision \
  move_wait \
  move_slow_list

$(eval $(call top_test,move_old_burst_at_fl,default,moves,1,variant=0))
$(eval $(call top_test,move_tune_full_frame,default,moves,1,variant=1))
$(eval $(call top_test,move_slot_across_blackout,default,moves,1,variant=2))
$(eval $(call top_test,move_slot_across_blackout_small4,small4,moves,1,variant=2))
$(eval $(call top_test,move_after_repeat,default,moves,1,variant=3))
$(eval $(call top_test,move_after_resync,default,moves,1,variant=4))
$(eval $(call top_test,move_back,default,moves,1,variant=5))
$(eval $(call top_test,move_back_small4,small4,moves,1,variant=5))
$(eval $(call top_test,move_delay_rise,default,moves,1,variant=6))
$(eval $(call top_test,move_delay_rise_small4,small4,moves,1,variant=6))
$(eval $(call top_test,move_frame_length,default,moves,1,variant=7))
$(eval $(call top_test,move_frame_length_small4,small4,moves,1,variant=7))
$(eval $(call top_test,move_reactivate,default,moves,1,variant=8))
$(eval $(call top_test,move_reactivate_small4,small4,moves,1,variant=8))
$(eval $(call top_test,move_deactivate,default,moves,1,variant=9))
$(eval $(call top_test,move_collision,default,moves,1,variant=10))
$(eval $(call top_test,move_wait,default,moves,1,variant=11))
$(eval $(call top_test,move_slow_list,default,moves,1,variant=12))

# Quiet windows beside grants of another wavelength, the record cap over
# two frames, the commit checks of the wavelength fields and the load report,
# also read during each build
TOP_TESTS += \
  wavelength_quiet \
  wavelength_quiet_small4 \
  wavelength_record_cap \
  wavelength_commit_checks \
  wavelength_commit_checks_small \
  wavelength_commit_checks_small4 \
  load_report \
  load_report_small4 \
  load_report_during_build \
  load_report_during_build_small

$(eval $(call top_test,wavelength_quiet,default,wavelengths,1,variant=0))
$(eval $(call top_test,wavelength_quiet_small4,small4,wavelengths,1,variant=0))
$(eval $(call top_test,wavelength_record_cap,default,wavelengths,1,variant=1))
$(eval $(call top_test,wavelength_commit_checks,default,wavelengths,1,variant=2))
$(eval $(call top_test,wavelength_commit_checks_small,small,wavelengths,1,variant=2))
$(eval $(call top_test,wavelength_commit_checks_small4,small4,wavelengths,1,variant=2))
$(eval $(call top_test,load_report,default,wavelengths,1,variant=3))
$(eval $(call top_test,load_report_small4,small4,wavelengths,1,variant=3))
$(eval $(call top_test,load_report_during_build,default,wavelengths,1,variant=4))
$(eval $(call top_test,load_report_during_build_small,small,wavelengths,1,variant=4))

# Long runs, outside make test
LONG_TESTS += random_long wavelength_random_moves_long
include dv/tests_protect.mk

# PROTECTION SWITCHING UNDER TRAFFIC
# A switch with every entry reporting into all LOOKAHEAD predicted frames,
# the fronthaul wait measured from S + LOOKAHEAD on: automatic from a cut of
# port 0's fiber, and forced, followed by a build that takes both causes. A
# forced switch to a port with larger delays with ONU 0's last burst of
# S - 1 at the frame end. A random run with fiber cuts, fault pulses, forced
# commands and commits in flight; protect_random_long runs it for 2,000
# frames outside make test.
TOP_TESTS += \
  protect_traffic_automatic \
  protect_traffic_automatic_small \
  protect_traffic_forced \
  protect_traffic_forced_small \
  protect_traffic_no_rise \
  protect_larger_delays \
  protect_larger_delays_small \
  protect_random \
  protect_random_small \
  protect_random_small4

# The two default-build runs miss the 99.9% fronthaul wait from S + LOOKAHEAD,
# although every list matches the model. Reports for frames up to
# S + LOOKAHEAD - 1 were converted with the old port's delays, so where an
# ONU's delay rises at the switch their data reaches the OLT after its grants
# and then takes the first grants of S + LOOKAHEAD and the frame after, ahead
# of the data those grants were sized for. The specification has no rule
# for the displaced data yet, and the target stays as it is.
# protect_traffic_no_rise is the forced run with no delay rising at the
# switch, which must meet the target.
KNOWN_FAILING += protect_traffic_automatic protect_traffic_forced

$(eval $(call top_test,protect_traffic_automatic,default,protect_traffic,1,variant=0))
$(eval $(call top_test,protect_traffic_automatic_small,small,protect_traffic,1,variant=0))
$(eval $(call top_test,protect_traffic_forced,default,protect_traffic,1,variant=1))
$(eval $(call top_test,protect_traffic_forced_small,small,protect_traffic,1,variant=1))
$(eval $(call top_test,protect_traffic_no_rise,default,protect_traffic,1,variant=3))
$(eval $(call top_test,protect_larger_delays,default,protect_traffic,1,variant=2))
$(eval $(call top_test,protect_larger_delays_small,small,protect_traffic,1,variant=2))
$(eval $(call top_test,protect_random,default,protect_random,1,frames=40))
$(eval $(call top_test,protect_random_small,small,protect_random,1 2,))
$(eval $(call top_test,protect_random_small4,small4,protect_random,1,))
$(eval $(call top_test,protect_random_long,default,protect_random,3,frames=2000 watchdog=80000000))

# Under make coverage the small build's run takes its first seed only and the
# small four-wavelength run 40 frames. The default build's run stays at 40
# frames, because it needs at least one switch and makes only a few.
protect_random_small_COVERAGE_SEEDS := 1
protect_random_small4_COVERAGE_PLUSARGS := frames=40

LONG_TESTS += protect_random_long

# HELD LISTS
# The framer holds a list at its first beat while strobes come: a resync back
# that builds the held frame number again, without and with a new generation
# of the entry, and a resync that closes the held frame by the outcome
# timeout. A resync that discards an ended build four cycles after a held
# list ends, and the same 1,000 cycles after it.
TOP_TESTS += \
  held_list_resync_back \
  held_list_resync_back_small \
  held_list_generation \
  held_list_generation_small \
  discard_regrant \
  discard_regrant_small \
  discard_regrant_spaced_small \
  held_list_timeout \
  held_list_timeout_small \
  held_list_choice_wait \
  held_list_choice_wait_small

$(eval $(call top_test,held_list_resync_back,default,held_lists,1,variant=0))
$(eval $(call top_test,held_list_resync_back_small,small,held_lists,1,variant=0))
$(eval $(call top_test,held_list_generation,default,held_lists,1,variant=1))
$(eval $(call top_test,held_list_generation_small,small,held_lists,1,variant=1))
$(eval $(call top_test,discard_regrant,default,held_lists,1,variant=2))
$(eval $(call top_test,discard_regrant_small,small,held_lists,1,variant=2))
$(eval $(call top_test,discard_regrant_spaced_small,small,held_lists,1,variant=3))
$(eval $(call top_test,held_list_timeout,default,held_lists,1,variant=4))
$(eval $(call top_test,held_list_timeout_small,small,held_lists,1,variant=4))
$(eval $(call top_test,held_list_choice_wait,default,held_lists,1,variant=5))
$(eval $(call top_test,held_list_choice_wait_small,small,held_lists,1,variant=5))

# HELD LISTS OF THE CURRENT NUMBER
# An older list of frame n, held by the framer over a resync back to n - 2,
# is still open at the new strobe n while the build of n runs past that
# strobe and is discarded, so its bytes wait for the list chosen for strobe
# n: an empty record of a resync or a repeat, ending before that discard or
# after it. A strobe n that gets no list while the older list of n is still
# open at strobe n + 1. A build of n discarded before strobe n, whose strobe
# then gets a repeat that takes no build. A build started while a held empty
# record or repeat is being sent and another build waits, which gets the free
# buffer and ends after its strobe or, behind the empty record, before it.
TOP_TESTS += \
  held_orphan_empty \
  held_orphan_empty_small \
  held_orphan_empty_late \
  held_orphan_empty_late_small \
  held_orphan_repeat \
  held_orphan_repeat_small \
  held_orphan_repeat_late \
  held_orphan_repeat_late_small \
  held_orphan_strobe \
  held_orphan_strobe_small \
  held_orphan_early \
  held_orphan_early_small \
  held_orphan_empty_buffer \
  held_orphan_empty_buffer_small \
  held_orphan_repeat_buffer \
  held_orphan_repeat_buffer_small \
  held_orphan_empty_buffer_early \
  held_orphan_empty_buffer_early_small

$(eval $(call top_test,held_orphan_empty,default,held_orphan,1,variant=0))
$(eval $(call top_test,held_orphan_empty_small,small,held_orphan,1,variant=0))
$(eval $(call top_test,held_orphan_empty_late,default,held_orphan,1,variant=1))
$(eval $(call top_test,held_orphan_empty_late_small,small,held_orphan,1,variant=1))
$(eval $(call top_test,held_orphan_repeat,default,held_orphan,1,variant=2))
$(eval $(call top_test,held_orphan_repeat_small,small,held_orphan,1,variant=2))
$(eval $(call top_test,held_orphan_repeat_late,default,held_orphan,1,variant=3))
$(eval $(call top_test,held_orphan_repeat_late_small,small,held_orphan,1,variant=3))
$(eval $(call top_test,held_orphan_strobe,default,held_orphan,1,variant=4))
$(eval $(call top_test,held_orphan_strobe_small,small,held_orphan,1,variant=4))
$(eval $(call top_test,held_orphan_early,default,held_orphan,1,variant=5))
$(eval $(call top_test,held_orphan_early_small,small,held_orphan,1,variant=5))
$(eval $(call top_test,held_orphan_empty_buffer,default,held_orphan,1,variant=6))
$(eval $(call top_test,held_orphan_empty_buffer_small,small,held_orphan,1,variant=6))
$(eval $(call top_test,held_orphan_repeat_buffer,default,held_orphan,1,variant=7))
$(eval $(call top_test,held_orphan_repeat_buffer_small,small,held_orphan,1,variant=7))
$(eval $(call top_test,held_orphan_empty_buffer_early,default,held_orphan,1,variant=8))
$(eval $(call top_test,held_orphan_empty_buffer_early_small,small,held_orphan,1,variant=8))

# A build that overran strobe n - 1 ends near strobe n, and a COMMIT write is
# in its wait states at strobe n. Strobe n, with deadline 0, is placed by a
# search for the boundary between a build of n that started before it and
# one that never started, then swept across the COMMIT's wait states, every
# second cycle on the small build and every fourth on the default build. The
# build of n holds only bytes carried from n - 1, which its repeat must take.
TOP_TESTS += \
  repeat_binding_small \
  repeat_binding

$(eval $(call top_test,repeat_binding_small,small,repeat_binding,1,))
$(eval $(call top_test,repeat_binding,default,repeat_binding,1,variant=1))

# The same set-up with a port switch due at the build of n, by a forced
# command for n or by the automatic request of strobe n - 1 with the active
# port still faulted at strobe n. Strobe n has deadline 0 or one that the
# build of n meets. A build of n that starts before strobe n switches, and
# one that the COMMIT holds past the strobe leaves the switch to the build of
# n + 1. One ONU without a fronthaul entry is ranged on each port alone, so
# every list shows the port it was built on. The default build's run takes
# several minutes and runs by name only.
TOP_TESTS += switch_binding_small
LONG_TESTS += switch_binding

$(eval $(call top_test,switch_binding_small,small,repeat_binding,1,variant=2))
$(eval $(call top_test,switch_binding,default,repeat_binding,1,variant=3))

# The framer holds list n - 1 past strobe n's deadline while the build of n
# runs late and the build of n + 1 switches in a commit, so strobe n's list
# is chosen under the new EPOCH. Every best-effort Alloc-ID is backlogged to
# make the builds outlast MIN_STROBE_SPACING, as in repeat_binding. The
# default build's run adds nothing to the small build's and runs by name only.
TOP_TESTS += miss_after_commit_small
LONG_TESTS += miss_after_commit

$(eval $(call top_test,miss_after_commit_small,small,deadline_miss,1,variant=1))
$(eval $(call top_test,miss_after_commit,default,deadline_miss,1,variant=1))

# A build of the current frame discarded after its strobe and before the
# end of the repeat chosen for that strobe, just after an older list of the
# same number, held over a resync back, has ended. The older list is built,
# or is a repeat of an earlier frame.
TOP_TESTS += \
  held_discard_build \
  held_discard_build_small \
  held_discard_repeat \
  held_discard_repeat_small

$(eval $(call top_test,held_discard_build,default,held_discard,1,variant=0))
$(eval $(call top_test,held_discard_build_small,small,held_discard,1,variant=0))
$(eval $(call top_test,held_discard_repeat,default,held_discard,1,variant=1))
$(eval $(call top_test,held_discard_repeat_small,small,held_discard,1,variant=1))

# The second build of the current frame ends with no buffer in the cycle
# before its strobe, and the held list's last beat moves with the strobe.
TOP_TESTS += \
  held_discard_before_strobe_small \
  held_discard_before_strobe

$(eval $(call top_test,held_discard_before_strobe_small,small,held_discard,1,variant=2))
$(eval $(call top_test,held_discard_before_strobe,default,held_discard,1,variant=2))

# RESYNC BACK OVER A HELD LIST
# The framer holds the list of 103 while strobes 104 and 105 are replaced
# before their lists begin and a resync goes back to 104, or, in
# resync_back_dropped, while strobe 104 is replaced by a resync to 104
# itself. In resync_back_far it holds the list of 102 while a resync goes
# back to 96 and strobe 97 follows. The random runs hold lists over several
# strobes under random backpressure, with resyncs back and forward among the
# held strobes and fronthaul and best-effort traffic.
TOP_TESTS += \
  resync_back_held \
  resync_back_held_small \
  resync_back_dropped \
  resync_back_dropped_small \
  resync_back_far \
  resync_back_far_small \
  resync_back_held_random \
  resync_back_held_random_small

# resync_back_settled holds the second list of 103, after a resync back, once
# every record of entry 0 has moved. The outcomes of the first list of 103
# then receive every tag of entry 0, and a resync to 108 over the held list
# times 103 out. At the list's end entry 0 has no tag outstanding, so its
# remaining bytes move to the backlog with no OUT_TIMEOUT.
TOP_TESTS += \
  resync_back_settled \
  resync_back_settled_small

# resync_back_settled_regrant repeats that set-up with a regrant bound of 500
# bytes and holds the second list of 103 over strobes 104 and 105, so the
# builds started during the hold must leave the settled bytes alone and the
# first build after the list's end regrants them. resync_back_settled_timeout
# holds it over the resync to 108 with a bound of 0xFFFFFF.
TOP_TESTS += \
  resync_back_settled_regrant \
  resync_back_settled_regrant_small \
  resync_back_settled_timeout \
  resync_back_settled_timeout_small

# resync_back_unsent_tag repeats resync_back_settled with the second list of
# 103 held after the first record of entry 0. On the default build the
# outcome of the first list for the second tag of entry 0 comes before that
# tag's record is sent, so it is OUT_UNKNOWN, the tag is outstanding at the
# list's end, and the timeout flushes the bytes of entry 0. The small build
# has one tag per entry and settles as resync_back_settled does.
TOP_TESTS += \
  resync_back_unsent_tag \
  resync_back_unsent_tag_small

# resync_back_settled_started takes the second list of 103 up to its last
# beat, strobes 104 over it and lets that beat move after a COMMIT for 105
# has been refused with PASSED, before the advance hold ends. The build of
# 105 has then started, so the bytes settled at the list's end wait for the
# build of 106. resync_back_settled_started_timeout does the same over a
# resync to 108, which times 103 out at the list's end, and the bytes wait
# for the build of 110.
TOP_TESTS += \
  resync_back_settled_started \
  resync_back_settled_started_small \
  resync_back_settled_started_timeout \
  resync_back_settled_started_timeout_small

$(eval $(call top_test,resync_back_held,default,resync_held,1,variant=0))
$(eval $(call top_test,resync_back_held_small,small,resync_held,1,variant=0))
$(eval $(call top_test,resync_back_dropped,default,resync_held,1,variant=2))
$(eval $(call top_test,resync_back_dropped_small,small,resync_held,1,variant=2))
$(eval $(call top_test,resync_back_far,default,resync_held,1,variant=3))
$(eval $(call top_test,resync_back_far_small,small,resync_held,1,variant=3))
$(eval $(call top_test,resync_back_settled,default,resync_held,1,variant=4))
$(eval $(call top_test,resync_back_settled_small,small,resync_held,1,variant=4))
$(eval $(call top_test,resync_back_settled_regrant,default,resync_held,1,variant=5))
$(eval $(call top_test,resync_back_settled_regrant_small,small,resync_held,1,variant=5))
$(eval $(call top_test,resync_back_settled_timeout,default,resync_held,1,variant=6))
$(eval $(call top_test,resync_back_settled_timeout_small,small,resync_held,1,variant=6))
$(eval $(call top_test,resync_back_unsent_tag,default,resync_held,1,variant=7))
$(eval $(call top_test,resync_back_unsent_tag_small,small,resync_held,1,variant=7))
$(eval $(call top_test,resync_back_settled_started,default,resync_held,1,variant=8))
$(eval $(call top_test,resync_back_settled_started_small,small,resync_held,1,variant=8))
$(eval $(call top_test,resync_back_settled_started_timeout,default,resync_held,1,variant=9))
$(eval $(call top_test,resync_back_settled_started_timeout_small,small,resync_held,1,variant=9))
$(eval $(call top_test,resync_back_held_random,default,resync_held,1 2 3,variant=1))
$(eval $(call top_test,resync_back_held_random_small,small,resync_held,1 2 3,variant=1))

# Seeds of the default build's random run from a sweep of seeds 1 to 70. On
# seed 52 an outcome of an earlier list of a number meets a held list of the
# same number before the record of its tag has moved.
TOP_TESTS += resync_back_held_random_sweep
$(eval $(call top_test,resync_back_held_random_sweep,default,resync_held,22 29 52 62,variant=1))
resync_back_held_random_small_COVERAGE_SEEDS := 1

# STOPS
# ENABLE cleared while a list is held, the build of the next frame drains a
# bank of 1,000 reports and the other banks, carries, exposures and the
# backlog hold bytes; cleared at setups swept through the commit switch of a
# build that copies the Alloc-ID table, every 41 cycles on the small build
# and every 160 on the default build; and stops with no build in progress
# around which STATUS is read at each setup near the fall of RUNNING. Each
# stop is followed by a restart from clean state. The small build has the
# default build's 512 Alloc-ID entries, so its copy is as long, and the
# default build's sweep is coarser to keep CI short. The fall of RUNNING
# needs no build of its own for the default build.
TOP_TESTS += \
  stop_traffic \
  stop_traffic_small \
  stop_traffic_small4 \
  stop_switch \
  stop_switch_small \
  stop_edge_small

$(eval $(call top_test,stop_traffic,default,stop,1,variant=0))
$(eval $(call top_test,stop_traffic_small,small,stop,1,variant=0))
$(eval $(call top_test,stop_traffic_small4,small4,stop,1,variant=0))
$(eval $(call top_test,stop_switch,default,stop,1,variant=1 step=160))
$(eval $(call top_test,stop_switch_small,small,stop,1,variant=1))
$(eval $(call top_test,stop_edge_small,small,stop,1,variant=2))

