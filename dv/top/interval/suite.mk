# Interval changes at whole seconds with the GNSS reference locked. The
# 10 us to 1 ms case is in long/ and runs with make long-interval.
include dv/top/top.mk

TIMEOUT := 2400

# In the large build the model and the design both drop B in the fifth
# epoch, before the first change (see the known issues).
KNOWN_FAIL := test_interval_20us_round_trip_loop
