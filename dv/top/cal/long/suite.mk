# Long run outside CI (about 30 minutes on one core):
#   make suite SUITE=top-cal-long SUITE_DIR=dv/top/cal/long
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 5400
