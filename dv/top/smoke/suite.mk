include dv/top/top.mk

# The reset rule of the interface notes is open, see dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_first_cycle_blackout
