include dv/top/top.mk

# The capture unit's watermark assertion fires at the latency loads, see
# dv/model/QUESTIONS.rst.
