include dv/top/top.mk
VARIANTS := small

# Reorder assertions fire at steps of whole seconds, see dv/model/QUESTIONS.rst.
KNOWN_FAIL := test_step_whole_intervals_utc_past_second test_interval_change_short
