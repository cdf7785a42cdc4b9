TOPLEVEL := skd_twt_engine
SOURCES  := rtl/common/skd_fifo.v rtl/twt/skd_twt_engine_delay.v rtl/twt/skd_twt_part_add.v \
            rtl/twt/skd_twt_compress.v rtl/twt/skd_twt_engine_diff.v rtl/twt/skd_twt_engine_add.v \
            rtl/twt/skd_twt_engine_mul.v rtl/twt/skd_twt_engine_sample.v rtl/twt/skd_twt_engine.v
CHECKERS := dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_twt_engine_checker.sv dv/checkers/skd_twt_engine_bind.sv
VARIANTS := large small

ifeq ($(VARIANT),large)
PARAMS := N_FIB=4
endif
ifeq ($(VARIANT),small)
PARAMS := N_FIB=2
endif
