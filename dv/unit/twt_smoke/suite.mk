TOPLEVEL := skd_twt
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_event_counter.v \
            rtl/tsc/skd_tsc_key.v rtl/twt/skd_twt_crc.v rtl/twt/skd_twt_time_add.v \
            rtl/twt/skd_twt_time_compare.v rtl/twt/skd_twt_tx.v rtl/twt/skd_twt_rx.v \
            rtl/twt/skd_twt_bound.v rtl/twt/skd_twt_mark_queue.v rtl/twt/skd_twt_pair.v \
            rtl/twt/skd_twt_port.v rtl/twt/skd_twt_engine_delay.v rtl/twt/skd_twt_part_add.v \
            rtl/twt/skd_twt_compress.v rtl/twt/skd_twt_engine_diff.v rtl/twt/skd_twt_engine_add.v \
            rtl/twt/skd_twt_engine_mul.v rtl/twt/skd_twt_engine_sample.v \
            rtl/twt/skd_twt_engine.v rtl/twt/skd_twt_link.v rtl/twt/skd_twt_cal_parts.v \
            rtl/twt/skd_twt_cal.v rtl/twt/skd_twt_unpaired_counter.v rtl/twt/skd_twt_regs.v \
            rtl/twt/skd_twt.v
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
