# Top-level tests of protection switching, registered with the top_test
# macro of dv/tests.mk.
