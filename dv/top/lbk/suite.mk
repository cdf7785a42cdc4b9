include dv/top/top.mk

# The capture unit's watermark assertion fires at the latency load, see
# dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_loopback_b_channel_tracking
