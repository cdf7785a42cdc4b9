# The statistics-engine harness with the servo and the single-member
# ensemble of the epoch program, so the ROM is assembled without the Allan
# and ensemble sections.
SERVO_ROM := $(BUILD)/$(MODE)/$(SUITE)/skd_alu_rom_servo.v

TOPLEVEL := skd_stat_tb
SOURCES  := rtl/alu/skd_alu.v rtl/alu/skd_alu_exec.v rtl/alu/skd_alu_mul.v \
            rtl/alu/skd_alu_regfile.v rtl/alu/skd_alu_seed.v $(SERVO_ROM) \
            rtl/srv/skd_srv.v rtl/srv/skd_srv_spi.v rtl/common/skd_ram_1rw.v \
            dv/unit/stat/skd_stat_tb.v
INCDIRS  := rtl/include rtl/alu
CHECKERS := dv/checkers/skd_alu_checker.sv dv/checkers/skd_alu_bind.sv \
            dv/checkers/skd_srv_checker.sv dv/checkers/skd_srv_bind.sv
RANDOM_START := skd_alu skd_srv
# The cases run in one simulation, because pairs of them share a scenario
# that the test module simulates once and keeps.
TIMEOUT  := 3600

$(MODE)-run: $(SERVO_ROM)

$(SERVO_ROM): ucode/main.s ucode/lib.s ucode/srv.s ucode/skd_asm.py
	@mkdir -p $(dir $@)
	@$(PYTHON) ucode/skd_asm.py ucode/main.s ucode/lib.s ucode/srv.s -o $@ > /dev/null

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
