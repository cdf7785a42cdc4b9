# Microprogram ROM and reciprocal seed table, generated from the sources.
UCODE_SOURCES := ucode/main.s ucode/lib.s ucode/srv.s $(wildcard ucode/avar.s ucode/ens.s)

.PHONY: ucode ucode-check

ucode:
	$(PYTHON) ucode/skd_asm.py $(UCODE_SOURCES) -o rtl/alu/skd_alu_rom.v
	$(PYTHON) ucode/skd_seed.py -o rtl/alu/skd_alu_seed.v

# Fails when the committed tables differ from what the sources give.
ucode-check:
	@mkdir -p $(BUILD)/ucode
	@$(PYTHON) ucode/skd_asm.py $(UCODE_SOURCES) -o $(BUILD)/ucode/skd_alu_rom.v
	@$(PYTHON) ucode/skd_seed.py -o $(BUILD)/ucode/skd_alu_seed.v
	@cmp rtl/alu/skd_alu_rom.v $(BUILD)/ucode/skd_alu_rom.v
	@cmp rtl/alu/skd_alu_seed.v $(BUILD)/ucode/skd_alu_seed.v
	@echo "ucode: ROM and seed table match their sources"
