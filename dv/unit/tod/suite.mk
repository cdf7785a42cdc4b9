TOPLEVEL := skd_tod
SOURCES  := rtl/common/skd_ram_1r1w.v $(sort $(wildcard rtl/tod/*.v))
CHECKERS := dv/checkers/skd_tod_checker.sv dv/checkers/skd_tod_bind.sv
PARAMS   := N_OUT=2 N_FIB=2
TIMEOUT  := 1200

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
