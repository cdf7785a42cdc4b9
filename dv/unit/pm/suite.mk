TOPLEVEL := skd_pm
SOURCES  := rtl/gref/skd_gref_add.v rtl/gref/skd_gref_time_diff.v rtl/pm/skd_pm_div3.v \
            rtl/pm/skd_pm_ref.v rtl/pm/skd_pm_bedge.v rtl/pm/skd_pm_regs.v rtl/pm/skd_pm.v
CHECKERS := dv/checkers/skd_pm_checker.sv dv/checkers/skd_pm_bind.sv

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
