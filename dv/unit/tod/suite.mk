TOPLEVEL := skd_tod
SOURCES  := rtl/common/skd_ram_1r1w.v $(sort $(wildcard rtl/tod/*.v))
CHECKERS := dv/checkers/skd_tod_checker.sv dv/checkers/skd_tod_bind.sv
PARAMS   := N_OUT=2
