TOPLEVEL := skd_event_counter
SOURCES  := rtl/common/skd_event_counter.v
CHECKERS := dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
VARIANTS := clear_wins event_wins count_after_clear wide_step

ifeq ($(VARIANT),clear_wins)
PARAMS := WIDTH=4 STEP_W=1 CLEAR_RULE=\"CLEAR_WINS\"
export COUNTER_RULE := CLEAR_WINS
endif
ifeq ($(VARIANT),event_wins)
PARAMS := WIDTH=4 STEP_W=1 CLEAR_RULE=\"EVENT_WINS\"
export COUNTER_RULE := EVENT_WINS
endif
ifeq ($(VARIANT),count_after_clear)
PARAMS := WIDTH=4 STEP_W=1 CLEAR_RULE=\"COUNT_AFTER_CLEAR\"
export COUNTER_RULE := COUNT_AFTER_CLEAR
endif
ifeq ($(VARIANT),wide_step)
PARAMS := WIDTH=6 STEP_W=3 CLEAR_RULE=\"CLEAR_WINS\"
export COUNTER_RULE := CLEAR_WINS
endif
