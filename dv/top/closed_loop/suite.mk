include dv/top/top.mk
VARIANTS := small

# Reorder assertions fire at the UTC step, see dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_loop_lock_and_steady_state
