# Statistical targets of the fiber unit with short epochs: the unit under an
# ideal time of day, stations on every port and the model in cycle order.
TOPLEVEL := skd_twt_tb
SOURCES  := $(sort $(wildcard rtl/twt/*.v)) rtl/tsc/skd_tsc_key.v rtl/common/skd_fifo.v \
            dv/unit/twt_stat/skd_twt_tb.v
CHECKERS := $(sort $(filter-out %_bind.sv,$(wildcard dv/checkers/skd_twt*.sv))) \
            $(sort $(wildcard dv/checkers/skd_twt*_bind.sv)) \
            dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv
PARAMS   := N_FIB=4
VARIANTS := checked stat
SPLIT    := each
TIMEOUT  := 900
RANDOM_START = $(sort $(basename $(notdir $(wildcard rtl/twt/*.v)))) skd_fifo

# The calibration cases run 2^12 and 2^14 epochs in a variant of their own.
ifeq ($(VARIANT),stat)
TEST_MODULE := test_twt_stat_long
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
