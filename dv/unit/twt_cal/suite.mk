TOPLEVEL := skd_twt_cal
SOURCES  := rtl/common/skd_fifo.v rtl/twt/skd_twt_cal_parts.v rtl/twt/skd_twt_cal.v
CHECKERS := dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_twt_cal_checker.sv dv/checkers/skd_twt_cal_bind.sv
