# The whole statistics engine: the committed epoch program with the Allan and
# ensemble sections, on the small build's number of Allan levels.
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
VARIANTS := small large

ifeq ($(VARIANT),small)
PARAMS := N_TAU=11
endif
ifeq ($(VARIANT),large)
PARAMS := N_TAU=17
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
