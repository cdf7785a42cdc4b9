TOPLEVEL := skd_twt
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_event_counter.v rtl/tsc/skd_tsc_key.v \
            $(sort $(wildcard rtl/twt/*.v))
CHECKERS := dv/checkers/skd_fifo_checker.sv \
            dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv \
            dv/checkers/skd_twt_port_checker.sv dv/checkers/skd_twt_port_bind.sv \
            dv/checkers/skd_twt_engine_checker.sv dv/checkers/skd_twt_engine_bind.sv \
            dv/checkers/skd_twt_link_checker.sv dv/checkers/skd_twt_link_bind.sv \
            dv/checkers/skd_twt_cal_checker.sv dv/checkers/skd_twt_cal_parts_checker.sv \
            dv/checkers/skd_twt_cal_bind.sv \
            dv/checkers/skd_twt_regs_checker.sv dv/checkers/skd_twt_regs_bind.sv \
            dv/checkers/skd_twt_checker.sv dv/checkers/skd_twt_bind.sv
VARIANTS := large small

ifeq ($(VARIANT),large)
PARAMS := N_FIB=4
endif
ifeq ($(VARIANT),small)
PARAMS := N_FIB=2
endif
