# Long run outside CI: make long-interval. A 1 ms epoch is 480,000 cycles.
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 3600
