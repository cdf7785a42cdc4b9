include dv/top/top.mk

# The capture unit's watermark assertion fires at the latency loads, see
# dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_rated_load_all_channels test_same_and_adjacent_periods_unequal_latency
