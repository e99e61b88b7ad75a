# Read with the makefile that Verilator writes for a binary of all top-level
# tests. Verilator inlines every task that a test calls, so each test body
# becomes one coroutine of several megabytes that the compiler optimizes for
# minutes and that runs for little of the time. The files made mostly of such
# a body are compiled without optimization and without the precompiled header,
# which is built for the other options.

TEST_BODY_FILES := $(shell awk -f $(dir $(lastword $(MAKEFILE_LIST)))test_bodies.awk \
  $(VM_PREFIX)___024root__[0-9]*.cpp 2> /dev/null)

$(TEST_BODY_FILES:.cpp=.o): override OPT_FAST = -O0
$(TEST_BODY_FILES:.cpp=.o): VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
