TOPLEVEL := skd_twt_link
SOURCES  := rtl/twt/skd_twt_part_add.v rtl/twt/skd_twt_link.v
CHECKERS := dv/checkers/skd_twt_link_checker.sv dv/checkers/skd_twt_link_bind.sv
