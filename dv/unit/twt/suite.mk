TOPLEVEL := skd_twt
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_event_counter.v rtl/tsc/skd_tsc_key.v $(sort $(wildcard rtl/twt/*.v))
CHECKERS := dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv \
            dv/checkers/skd_twt_port_checker.sv dv/checkers/skd_twt_port_bind.sv \
            dv/checkers/skd_twt_engine_checker.sv dv/checkers/skd_twt_engine_bind.sv \
            dv/checkers/skd_twt_link_checker.sv dv/checkers/skd_twt_link_bind.sv \
            dv/checkers/skd_twt_cal_checker.sv dv/checkers/skd_twt_cal_parts_checker.sv \
            dv/checkers/skd_twt_cal_bind.sv \
            dv/checkers/skd_twt_regs_checker.sv dv/checkers/skd_twt_regs_bind.sv \
            dv/checkers/skd_twt_checker.sv dv/checkers/skd_twt_bind.sv
VARIANTS := four two
TIMEOUT  := 1200

ifeq ($(VARIANT),four)
PARAMS := N_FIB=4
endif
ifeq ($(VARIANT),two)
PARAMS := N_FIB=2
endif

# The two-port build runs the register, exchange, reply-table and first
# random cases, because the model costs about half a millisecond a cycle.
ifeq ($(VARIANT),two)
TEST_MODULE := test_twt_two
endif

# Each case draws from its own seeded generator, so the long ones run apart.
SPLIT_four := reply_table f3_steps_and_restart long_window c4_wide_windows random_seed_1 random_seed_2 \
              random_seed_3 p1_tick_at_a_decision disable_and_reset link_lost_and_regained \
              interval_change
