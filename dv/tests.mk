# Top-level tests on the default build and, as NAME_small, on the small build.
# random_long is the 2,000-frame run; +frames=N changes its length.

TOP_TB_FILES = dv/models/models.f $(sort $(wildcard dv/checkers/*.sv)) dv/tb/tb.f

# $(call top_test,name,build,test file,seeds,parameters)
define top_test
$(1)_TOP := tb_dsc_top
$(1)_FILES = rtl/build_$(2).f $$(TOP_TB_FILES) dv/tests/test_$(3).sv
$(1)_SEEDS := $(4)
$(1)_PARAMS := $(5)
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
  upstream_efficiency_small

$(eval $(call top_test,fronthaul_path,default,fronthaul_path,1,))
$(eval $(call top_test,fronthaul_path_small,small,fronthaul_path,1,))
$(eval $(call top_test,fronthaul_path_one,default,fronthaul_path,2,VARIANT=1))
$(eval $(call top_test,radio_slot_boundary,default,radio_slot_boundary,1,VARIANT=0))
$(eval $(call top_test,radio_slot_boundary_wide,default,radio_slot_boundary,1,VARIANT=1))
$(eval $(call top_test,radio_slot_boundary_small,small,radio_slot_boundary,1,VARIANT=1))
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
$(eval $(call top_test,random_long,default,random_traffic,3,FRAMES=2000 WATCHDOG=60000000))

# Long runs, outside make test
LONG_TESTS += random_long
