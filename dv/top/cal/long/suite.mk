# Long run outside CI (about 30 minutes on one core): make long-cal
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 5400
