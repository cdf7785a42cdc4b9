# The whole block on a 10 us epoch with every ensemble and Allan register at
# its reset value. The cases run on the loop harness, so they live with it.
# make test runs the short form of each case (60 to 64 epochs). The long
# forms (240, 80 and 120 epochs) run with make top-ens_reset VARIANTS=long
# (small build) or VARIANTS=long-large, outside CI. The case of a member
# dropped again runs 19 epochs in every form.
include dv/top/top.mk

TEST_DIR := dv/top/loop
TIMEOUT  := 1800

ifneq ($(filter long long-large,$(VARIANT)),)
export ENS_RESET_LENGTH := long
PARAMS  := N_IN=4 N_OUT=2 N_TAU=11 N_FIB=2
TIMEOUT := 7200
endif
ifeq ($(VARIANT),long-large)
PARAMS := N_IN=16 N_OUT=8 N_TAU=17 N_FIB=4
endif
