TOPLEVEL := skd_avar
SOURCES  := rtl/common/skd_ram_1rw.v rtl/common/skd_ram_1r1w.v rtl/avar/skd_avar_sched.v \
            rtl/avar/skd_avar_host.v rtl/avar/skd_avar.v
CHECKERS := dv/checkers/skd_avar_checker.sv dv/checkers/skd_avar_bind.sv
FILELISTS := dv/checkers/skd_common.f
VARIANTS := large small stat budget
SPLIT_stat := each

ifeq ($(VARIANT),large)
PARAMS := N_TAU=17
endif
ifeq ($(VARIANT),small)
PARAMS := N_TAU=11
endif

# The statistics runs assemble the Allan and ensemble sections behind a small
# epoch program into the sequencer's ROM, and drive the sequencer, skd_avar
# and skd_ens together. The long variant is run by hand (make unit-avar
# VARIANTS=long) and covers more levels in a longer run.
STAT_ROM := $(BUILD)/$(MODE)/$(SUITE)/$(VARIANT)-rom/skd_alu_rom_stat.v
ifneq ($(filter stat long,$(VARIANT)),)
TOPLEVEL    := tb_avar_stat
TEST_MODULE := test_avar_stat
SOURCES     += rtl/ens/skd_ens_check.v rtl/ens/skd_ens_host.v rtl/ens/skd_ens.v \
               rtl/alu/skd_alu.v rtl/alu/skd_alu_exec.v rtl/alu/skd_alu_mul.v \
               rtl/alu/skd_alu_regfile.v rtl/alu/skd_alu_seed.v $(STAT_ROM) \
               dv/unit/avar/tb_avar_stat.v
INCDIRS     := rtl/include rtl/alu
CHECKERS    += dv/checkers/skd_ens_checker.sv dv/checkers/skd_ens_bind.sv \
               dv/checkers/skd_alu_checker.sv dv/checkers/skd_alu_bind.sv
PARAMS      := N_TAU=17
RANDOM_START := skd_avar skd_ens skd_alu
TIMEOUT     := 900

$(MODE)-run: $(STAT_ROM)

$(STAT_ROM): dv/unit/avar/stat_driver.s ucode/lib.s ucode/avar.s ucode/ens.s ucode/skd_asm.py
	@mkdir -p $(dir $@)
	@$(PYTHON) ucode/skd_asm.py dv/unit/avar/stat_driver.s ucode/lib.s ucode/avar.s \
	    ucode/ens.s -o $@ > /dev/null
endif
ifeq ($(VARIANT),long)
export AVAR_EPOCH_SCALE := 12
TIMEOUT := 36000
endif

# The budget run takes the whole epoch program, servo included, on the
# statistics engine testbench to the epoch where every level is due.
FULL_ROM := $(BUILD)/$(MODE)/$(SUITE)/budget-rom/skd_alu_rom.v
ifeq ($(VARIANT),budget)
TOPLEVEL     := skd_stat_tb
TEST_MODULE  := test_avar_budget
SOURCES      := rtl/alu/skd_alu.v rtl/alu/skd_alu_exec.v rtl/alu/skd_alu_mul.v \
                rtl/alu/skd_alu_regfile.v rtl/alu/skd_alu_seed.v $(FULL_ROM) \
                rtl/srv/skd_srv.v rtl/srv/skd_srv_spi.v rtl/common/skd_ram_1rw.v \
                rtl/common/skd_ram_1r1w.v rtl/avar/skd_avar_sched.v rtl/avar/skd_avar_host.v \
                rtl/avar/skd_avar.v rtl/ens/skd_ens_check.v rtl/ens/skd_ens_host.v \
                rtl/ens/skd_ens.v dv/unit/stat/skd_stat_tb.v
INCDIRS      := rtl/include rtl/alu
CHECKERS     := dv/checkers/skd_alu_checker.sv dv/checkers/skd_alu_bind.sv \
                dv/checkers/skd_srv_checker.sv dv/checkers/skd_srv_bind.sv \
                dv/checkers/skd_avar_checker.sv dv/checkers/skd_avar_bind.sv \
                dv/checkers/skd_ens_checker.sv dv/checkers/skd_ens_bind.sv
DEFINES      := SKD_STAT_ENSEMBLE
PARAMS       := N_TAU=17
RANDOM_START := skd_alu skd_srv skd_avar skd_ens

$(MODE)-run: $(FULL_ROM)

$(FULL_ROM): ucode/main.s ucode/lib.s ucode/srv.s ucode/avar.s ucode/ens.s ucode/skd_asm.py
	@mkdir -p $(dir $@)
	@$(PYTHON) ucode/skd_asm.py ucode/main.s ucode/lib.s ucode/srv.s ucode/avar.s \
	    ucode/ens.s -o $@ > /dev/null
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
