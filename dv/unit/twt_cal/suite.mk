TOPLEVEL := skd_twt_cal
SOURCES  := rtl/twt/skd_twt_cal_parts.v rtl/twt/skd_twt_cal.v
CHECKERS := dv/checkers/skd_twt_cal_checker.sv dv/checkers/skd_twt_cal_parts_checker.sv \
            dv/checkers/skd_twt_cal_bind.sv
