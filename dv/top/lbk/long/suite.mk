# Long run outside CI (about 20 minutes):
#   make suite SUITE=top-lbk-long SUITE_DIR=dv/top/lbk/long
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 3600
