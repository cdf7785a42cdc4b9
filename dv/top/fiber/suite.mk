# Fiber ports of the whole block: stations behind 4 km of fibre on every
# port, each exchange against the model.
include dv/top/top.mk

TIMEOUT := 1200
