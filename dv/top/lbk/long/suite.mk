# Long run outside CI (about 6 minutes of one core)
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 3600
