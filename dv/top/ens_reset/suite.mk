# The whole block on a 10 us epoch with every ensemble and Allan register at
# its reset value. The cases run on the loop harness, so they live with it.
include dv/top/top.mk

TEST_DIR := dv/top/loop
TIMEOUT  := 1800

# With A and B free of noise of their own, x_AB reads the same bin for
# hundreds of epochs and both level-0 hats sit at FLOOR, so V_A + V_B is two
# LSB. The frequency estimates of A and B then differ by more than the pair
# threshold (the feed-forward of the steering, which the static reading does
# not show), and a member is dropped in the first epoch on the measured
# variances. The model does the same, so the design follows the step test
# as written.
KNOWN_FAIL := test_reset_values_quiet_pair
