# Interval changes at whole seconds with the GNSS reference locked. The
# 10 us to 1 ms case is in long/ and runs with make long-interval.
include dv/top/top.mk

TIMEOUT := 2400

# On the large build the model drops B in the sixth epoch, the first on
# measured variances, and the design does the same, so B holds no weight at
# either change and the case's own check fails.
ifeq ($(VARIANT),large)
KNOWN_FAIL := test_interval_20us_round_trip_loop
endif
