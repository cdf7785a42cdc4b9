include dv/top/top.mk

# The capture unit's watermark assertion fires whenever a latency in use
# rises, see dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_loopback_b_channel_tracking test_collision_live_event_before_inside_after_gate
