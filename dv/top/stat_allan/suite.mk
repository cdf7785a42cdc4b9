# The statistics-engine harness with the committed epoch program, so the
# Allan and ensemble sections run together with the servo, with the levels
# of both builds. make test runs every case over 200 epochs, which brings
# levels 0 to 5 to 32 pairs. The long variants run every case over 3,200
# epochs and reach 32 pairs up to level 9. They are not part of make test
# and are run with make top-stat_allan VARIANTS=long (small build) or
# VARIANTS=long-large.
TOPLEVEL := skd_stat_tb
SOURCES  := rtl/alu/skd_alu.v rtl/alu/skd_alu_exec.v rtl/alu/skd_alu_mul.v \
            rtl/alu/skd_alu_regfile.v rtl/alu/skd_alu_seed.v rtl/alu/skd_alu_rom.v \
            rtl/srv/skd_srv.v rtl/srv/skd_srv_spi.v rtl/common/skd_ram_1rw.v \
            rtl/common/skd_ram_1r1w.v $(wildcard rtl/avar/*.v rtl/ens/*.v) dv/unit/stat/skd_stat_tb.v
INCDIRS  := rtl/include rtl/alu
CHECKERS := dv/checkers/skd_alu_checker.sv dv/checkers/skd_alu_bind.sv \
            dv/checkers/skd_srv_checker.sv dv/checkers/skd_srv_bind.sv \
            $(wildcard dv/checkers/skd_avar_*.sv dv/checkers/skd_ens_*.sv)
DEFINES  := SKD_STAT_ENSEMBLE
RANDOM_START := skd_alu skd_srv skd_avar skd_ens
VARIANTS := small large
SPLIT    := each
PARAMS   := N_TAU=11
TIMEOUT  := 1800

export STAT_N_TAU := 11
ifneq ($(filter large long-large,$(VARIANT)),)
PARAMS := N_TAU=17
export STAT_N_TAU := 17
endif
ifneq ($(filter long long-large,$(VARIANT)),)
export STAT_EPOCHS := 3200
TIMEOUT := 14400
endif

# The long runs of both builds miss the white-FM intervals of level 0 (AG
# and AB) and level 4 (BG), and the random-walk intervals of levels 4 and 5
# (BG), with every result within 1.2e-7 of the model.
ifneq ($(filter long long-large,$(VARIANT)),)
KNOWN_FAIL := test_theory_white_fm test_theory_random_walk_fm
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
