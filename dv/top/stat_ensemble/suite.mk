# The statistics-engine harness with the committed epoch program. Each test
# runs the Allan and ensemble models on the words it writes.
# test_ensemble_time runs the specification's 2,000 epochs.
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
PARAMS   := N_TAU=11
TIMEOUT  := 2400
SPLIT    := each

export STAT_N_TAU := 11

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
