TOPLEVEL := skd_gref
# The nine cases run in one simulation of about six minutes on an idle
# machine. The wall-clock limit leaves room for a machine at four times its
# cores, where one run reached 1,200 s.
TIMEOUT  := 2400
SOURCES  := rtl/common/skd_fifo.v rtl/gref/skd_gref_add.v rtl/gref/skd_gref_time_diff.v \
            rtl/gref/skd_gref_grid.v \
            rtl/gref/skd_gref_corr.v rtl/gref/skd_gref_decide.v rtl/gref/skd_gref_regs.v \
            rtl/gref/skd_gref.v
CHECKERS := dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_gref_checker.sv dv/checkers/skd_gref_bind.sv

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
