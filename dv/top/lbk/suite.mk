include dv/top/top.mk

# The capture unit's watermark assertion fires whenever a latency in use
# rises, see dv/model/QUESTIONS.rst.
