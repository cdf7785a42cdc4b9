# The whole block on a 10 us epoch, in both builds. make test runs the short
# cases of test_loop.py, test_held.py and test_acquire.py (tens of epochs).
# The cases of 300 and 500 epochs are in test_loop_long.py and run on the
# small build with make top-loop VARIANTS=long.
include dv/top/top.mk

ifeq ($(VARIANT),long)
PARAMS      := N_IN=4 N_OUT=2 N_TAU=11 N_FIB=2
TEST_MODULE := test_loop_long
TIMEOUT     := 14400
endif

# The servo case across an interval change adds a few minutes to each build.
ifneq ($(VARIANT),long)
TEST_MODULE := test_loop,test_held,test_acquire
TIMEOUT     := 1800
endif
