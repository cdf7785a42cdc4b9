include dv/top/top.mk
VARIANTS := small

