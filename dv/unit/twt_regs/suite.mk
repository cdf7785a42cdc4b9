TOPLEVEL := skd_twt_regs
SOURCES  := rtl/common/skd_event_counter.v rtl/twt/skd_twt_unpaired_counter.v rtl/twt/skd_twt_regs.v
CHECKERS := dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv \
            dv/checkers/skd_twt_regs_checker.sv dv/checkers/skd_twt_regs_bind.sv
VARIANTS := large small

ifeq ($(VARIANT),large)
PARAMS := N_FIB=4
endif
ifeq ($(VARIANT),small)
PARAMS := N_FIB=2
endif
