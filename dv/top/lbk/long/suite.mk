# Long run outside CI (about 30 minutes on one core):
#   make suite SUITE=top-lbk-long SUITE_DIR=dv/top/lbk/long
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 3600

# The capture unit's watermark assertion fires at the latency load, see
# dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_loopback_residual_500_epochs
