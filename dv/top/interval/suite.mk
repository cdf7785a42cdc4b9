# Interval changes at whole seconds with the GNSS reference locked. The
# 10 us to 1 ms case is in long/ and runs with make long-interval.
include dv/top/top.mk

TIMEOUT := 2400
