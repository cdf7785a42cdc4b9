TOPLEVEL := skd_tsc
SOURCES  := rtl/common/skd_fifo.v rtl/tsc/skd_tsc_key.v rtl/tsc/skd_tsc_step.v \
            rtl/tsc/skd_tsc_generation.v rtl/tsc/skd_tsc_capture.v \
            rtl/tsc/skd_tsc_merge.v rtl/tsc/skd_tsc_watermark.v rtl/tsc/skd_tsc_reorder.v \
            rtl/tsc/skd_tsc_slots.v rtl/tsc/skd_tsc_buffer.v rtl/common/skd_ram_1r1w.v \
            rtl/tsc/skd_tsc_route.v rtl/tsc/skd_tsc_regs.v rtl/tsc/skd_tsc.v
CHECKERS := dv/checkers/skd_tsc_checker.sv dv/checkers/skd_tsc_reorder_checker.sv \
            dv/checkers/skd_tsc_slots_checker.sv dv/checkers/skd_ram_1r1w_checker.sv \
            dv/checkers/skd_tsc_bind.sv dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv
VARIANTS := small large errors

ifeq ($(VARIANT),small)
PARAMS := N_IN=4 N_FIB=2
endif
ifeq ($(VARIANT),large)
PARAMS := N_IN=16 N_FIB=4
endif

# Corrected records that break the arrival contract on purpose, with the
# checker's arrival assertions replaced by the unit's own status bits.
ifeq ($(VARIANT),errors)
PARAMS      := N_IN=4 N_FIB=2
DEFINES     := SKD_TSC_CONTRACT_ERRORS
TEST_MODULE := test_tsc_errors
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
