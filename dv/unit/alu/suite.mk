# The unit test runs its own program, assembled from alu_programs.py into a
# ROM that replaces the epoch program.
ALU_TEST_ROM := $(BUILD)/$(MODE)/$(SUITE)/skd_alu_rom_test.v

TOPLEVEL := skd_alu
SOURCES  := rtl/alu/skd_alu.v rtl/alu/skd_alu_exec.v rtl/alu/skd_alu_mul.v \
            rtl/alu/skd_alu_regfile.v rtl/alu/skd_alu_seed.v $(ALU_TEST_ROM)
INCDIRS  := rtl/include rtl/alu
CHECKERS := dv/checkers/skd_alu_checker.sv dv/checkers/skd_alu_bind.sv
DEFINES  := SKD_ALU_RUN_BOUND=70000
TIMEOUT  := 300
VARIANTS := default mul

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv

ifeq ($(VARIANT),)
$(MODE)-run: $(ALU_TEST_ROM)

$(ALU_TEST_ROM): dv/unit/alu/alu_programs.py ucode/skd_asm.py ucode/lib.s
	@mkdir -p $(dir $@)
	@$(PYTHON) dv/unit/alu/alu_programs.py -o $@
endif

# The multiplier on its own, with far more operands than the sequencer's
# program can carry.
ifeq ($(VARIANT),mul)
TOPLEVEL    := skd_alu_mul
TEST_MODULE := test_alu_mul
SOURCES     := rtl/alu/skd_alu_mul.v
CHECKERS    := dv/checkers/skd_alu_mul_checker.sv dv/checkers/skd_alu_mul_bind.sv
DEFINES     :=
TIMEOUT     := 600
endif
