.PHONY: tools-check

tools-check:
	@for tool in $(POPPY) $(VERILATOR) verilator_coverage slang $(GATESYN) cocotb-config \
	        $(SBY) yosys yosys-abc yosys-smtbmc bitwuzla; do \
	    command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(POPPY) --version
	@$(VERILATOR) --version
	@slang --version
	@$(GATESYN) --version
	@echo "cocotb $$(cocotb-config --version)"
	@echo "SymbiYosys $$($(SBY) --version 2>&1 | head -n 1)"
	@yosys -V
	@bitwuzla --version | head -n 1
