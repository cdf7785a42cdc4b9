TOPLEVEL := skd_lbk
SOURCES  := rtl/lbk/skd_lbk.v rtl/lbk/skd_lbk_corr.v rtl/lbk/skd_lbk_regs.v \
            rtl/lbk/skd_lbk_sched.v rtl/lbk/skd_lbk_track.v
CHECKERS := dv/checkers/skd_lbk_checker.sv dv/checkers/skd_lbk_bind.sv
TEST_MODULE := test_lbk,test_lbk_range
VARIANTS := large small
SPLIT    := each

ifeq ($(VARIANT),large)
PARAMS := N_IN=16 N_FIB=4
endif
ifeq ($(VARIANT),small)
PARAMS := N_IN=4 N_FIB=2
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
