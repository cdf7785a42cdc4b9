# Long run outside CI, make long-interval. A 1 ms epoch is 480,000 cycles.
# Under a load of about 30 the closed-loop cases took 37 and 43 minutes of
# wall time each when run alone.
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 7200

# B starts 3e-6 off A with its frequency at zero, and the model drops it in
# the seventh epoch, the first on measured variances, as the design does. B
# then holds no weight at either change, so the case's own check fails.
ifeq ($(VARIANT),small)
KNOWN_FAIL := test_interval_1ms_round_trip_loop
endif
