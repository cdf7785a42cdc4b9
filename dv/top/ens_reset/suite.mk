# The whole block on a 10 us epoch with every ensemble and Allan register at
# its reset value. The cases run on the loop harness, so they live with it.
include dv/top/top.mk

TEST_DIR := dv/top/loop
TIMEOUT  := 1800
