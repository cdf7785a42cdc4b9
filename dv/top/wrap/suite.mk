# The coarse-count cases deposit the count a little below 2^32 right after
# reset, so that it wraps a few epochs into the run. The seconds case
# reaches the 2^48 s wrap through host steps.
include dv/top/top.mk
