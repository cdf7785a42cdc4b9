# STOP_AT_ERROR=1 ends a Poppy run at its first error, so that a mutant run
# stops at the assertion that kills it. Verilator stops there by default.
ifdef STOP_AT_ERROR
POPPY_FLAGS += --stop-after-errors 1
endif
