TOPLEVEL := skd_twt
SOURCES  := $(sort $(wildcard rtl/twt/*.v))
CHECKERS := $(wildcard dv/checkers/skd_twt_checker.sv dv/checkers/skd_twt_bind.sv)
VARIANTS := four two
TIMEOUT  := 1200

ifeq ($(VARIANT),four)
PARAMS := N_FIB=4
endif
ifeq ($(VARIANT),two)
PARAMS := N_FIB=2
endif

# Shared blocks
SOURCES  += rtl/common/skd_fifo.v rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
