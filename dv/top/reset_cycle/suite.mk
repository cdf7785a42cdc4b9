# The reset rules of the ports in every reset cycle, from the random start
# and from traffic, in both builds.
include dv/top/top.mk
