include dv/top/top.mk
VARIANTS := small

# Reorder assertions fire at steps of whole seconds, see dv/model/QUESTIONS.rst.
