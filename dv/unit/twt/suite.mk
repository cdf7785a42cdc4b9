TOPLEVEL := skd_twt
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_event_counter.v rtl/tsc/skd_tsc_key.v $(sort $(wildcard rtl/twt/*.v))
CHECKERS := dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv \
            dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv \
            $(sort $(wildcard dv/checkers/skd_twt*_checker.sv dv/checkers/skd_twt*_bind.sv))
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
SPLIT_four := reply_table f3_steps_and_restart random_seed_1 random_seed_2 random_seed_3
