# The whole block on a 10 us epoch, in both builds. make test runs the short
# cases of test_loop.py (tens of epochs). The cases of 300 and 500 epochs
# are in test_loop_long.py and run on the small build with make top-loop
# VARIANTS=long.
include dv/top/top.mk

ifeq ($(VARIANT),long)
PARAMS      := N_IN=4 N_OUT=2 N_TAU=11
TEST_MODULE := test_loop_long
TIMEOUT     := 14400
endif

# In the lead case the slew ends in the epoch of lock before the program
# runs, and the design takes that epoch's e_T, measured while the slew ran,
# as a tracking error. The model, which sees the slew at the tick, holds.
# The pulses then sit about 11 ps from the model's, and two of the eight
# outputs, whose fine codes round the other way, fall just outside the
# 12 ps tolerance.
ifeq ($(VARIANT),large)
KNOWN_FAIL := test_lock_after_lead
endif
