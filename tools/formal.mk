# Formal proofs with SymbiYosys: every task of every formal/*/*.sby.
SBY            ?= sby
FORMAL_DIR      = $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_FILES   := $(sort $(wildcard formal/*/*.sby))

# Each task runs in its own work folder under build/formal. Only a status of
# PASS counts. A failure, an undecided proof, an error or a time-out fails
# the target, which still runs every other task.
.PHONY: formal

formal:
	@status=0; \
	for file in $(FORMAL_FILES); do \
	    unit=$$(basename $$(dirname $$file)); name=$$(basename $$file .sby); \
	    tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$$/d;p}' $$file | awk '{print $$1}'); \
	    for task in $${tasks:-default}; do \
	        work=$(abspath $(FORMAL_DIR))/$$unit-$$name-$$task; \
	        rm -rf $$work; mkdir -p $$(dirname $$work); \
	        (cd $$(dirname $$file) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$work $$(basename $$file) \
	            $$(test $$task = default || echo $$task)) > $$work.log 2>&1; \
	        result=$$(awk '{print $$1; exit}' $$work/status 2>/dev/null); \
	        echo "formal: $$unit/$$name $$task: $${result:-ERROR} (log in $$work.log)"; \
	        test "$$result" = PASS || status=1; \
	    done; \
	done; \
	exit $$status
