TOPLEVEL := skd_ens
SOURCES  := rtl/ens/skd_ens_check.v rtl/ens/skd_ens_host.v rtl/ens/skd_ens.v
CHECKERS := dv/checkers/skd_ens_checker.sv dv/checkers/skd_ens_bind.sv
VARIANTS := two three inject stat
SPLIT_stat := each

export ENS_SUITE_VARIANT := $(VARIANT)

ifeq ($(VARIANT),two)
PARAMS := N_MEMBERS=2
endif
ifeq ($(VARIANT),three)
PARAMS := N_MEMBERS=3
endif
ifeq ($(VARIANT),inject)
PARAMS  := N_MEMBERS=2
DEFINES := SKD_ENS_WEIGHT_INJECT
endif

# The statistics runs drive the sequencer, skd_avar and skd_ens together on
# the testbench of the Allan suite. The long variant is run by hand (make
# unit-ens VARIANTS=long) for the specification's 2,000 epochs.
STAT_ROM := $(BUILD)/$(MODE)/$(SUITE)/$(VARIANT)-rom/skd_alu_rom_stat.v
ifneq ($(filter stat long,$(VARIANT)),)
TOPLEVEL     := tb_avar_stat
TEST_MODULE  := test_ens_stat
SOURCES      := rtl/common/skd_ram_1rw.v rtl/common/skd_ram_1r1w.v \
                rtl/avar/skd_avar_sched.v rtl/avar/skd_avar_host.v rtl/avar/skd_avar.v \
                rtl/ens/skd_ens_check.v rtl/ens/skd_ens_host.v rtl/ens/skd_ens.v \
                rtl/alu/skd_alu.v rtl/alu/skd_alu_exec.v rtl/alu/skd_alu_mul.v \
                rtl/alu/skd_alu_regfile.v rtl/alu/skd_alu_seed.v $(STAT_ROM) \
                dv/unit/avar/tb_avar_stat.v
INCDIRS      := rtl/include rtl/alu
FILELISTS    := dv/checkers/skd_common.f
CHECKERS     += dv/checkers/skd_avar_checker.sv dv/checkers/skd_avar_bind.sv \
                dv/checkers/skd_alu_checker.sv dv/checkers/skd_alu_bind.sv
PARAMS       := N_TAU=17
RANDOM_START := skd_avar skd_ens skd_alu
# The nine cases take about 15 minutes of wall time on a loaded machine.
TIMEOUT      := 1800

$(MODE)-run: $(STAT_ROM)

$(STAT_ROM): dv/unit/avar/stat_driver.s ucode/lib.s ucode/avar.s ucode/ens.s ucode/skd_asm.py
	@mkdir -p $(dir $@)
	@$(PYTHON) ucode/skd_asm.py dv/unit/avar/stat_driver.s ucode/lib.s ucode/avar.s \
	    ucode/ens.s -o $@ > /dev/null
endif
ifeq ($(VARIANT),long)
export ENS_EPOCHS := 2000
TIMEOUT := 36000
endif

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
