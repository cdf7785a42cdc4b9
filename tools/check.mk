.PHONY: tools-check

tools-check:
	@for tool in $(POPPY) $(VERILATOR) verilator_coverage slang $(GATESYN) cocotb-config; do \
	    command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@$(POPPY) --version
	@$(VERILATOR) --version
	@slang --version
	@$(GATESYN) --version
	@echo "cocotb $$(cocotb-config --version)"
