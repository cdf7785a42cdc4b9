# The coarse count is deposited a little below 2^32 right after reset, so
# that it wraps a few epochs into the run.
include dv/top/top.mk
