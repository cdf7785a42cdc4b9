# Long run outside CI, make long-interval (15 minutes of wall time and 6 of
# CPU time in its last run with the first two cases). A 1 ms epoch is
# 480,000 cycles.
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 7200
