# Long runs outside CI (about an hour on one core):
#   make suite SUITE=top-closed_loop-long SUITE_DIR=dv/top/closed_loop/long
include dv/top/top.mk
VARIANTS := small
TIMEOUT  := 7200

# Reorder assertions fire at the UTC step, see dv/model/QUESTIONS.rst.
KNOWN_FAIL := all
