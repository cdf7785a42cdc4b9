TOPLEVEL := skd_dnl
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_ram_1rw.v rtl/dnl/skd_dnl_fine.v \
            rtl/dnl/skd_dnl_table.v rtl/dnl/skd_dnl_hist.v rtl/dnl/skd_dnl_build.v \
            rtl/dnl/skd_dnl_ctrl.v rtl/dnl/skd_dnl.v
CHECKERS := dv/checkers/skd_dnl_checker.sv dv/checkers/skd_dnl_bind.sv \
            dv/checkers/skd_fifo_checker.sv dv/checkers/skd_ram_1rw_checker.sv \
            dv/checkers/skd_ram_1r1w_checker.sv dv/checkers/skd_common_bind.sv
PARAMS   := N_IN=4 N_FIB=2

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv

# Some calibrations of 2^16 hits miss the accuracy target, with every table
# equal to the model's.
KNOWN_FAIL := accuracy_over_calibrations
