include dv/top/top.mk
