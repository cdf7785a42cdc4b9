# Formal proofs with SymbiYosys: every task of every formal/*/*.sby.
SBY              ?= sby
FORMAL_DIR        = $(BUILD)/formal
FORMAL_FILES     := $(sort $(wildcard formal/*/*.sby))
FORMAL_TIMEOUT   ?= 540
FORMAL_DEADLINE  ?= 900
FORMAL_JOBS      ?= $(shell nproc)

# Each task is a target of its own, named UNIT.FILE.TASK, so that make -j
# runs them in parallel. A file without tasks has the task default.
formal_tasks = $(or $(shell $(SBY) --dumptasks $(1) 2> /dev/null),default)
FORMAL_TASKS = $(eval FORMAL_TASKS := $(foreach file,$(FORMAL_FILES),\
    $(foreach task,$(call formal_tasks,$(file)),\
    $(notdir $(patsubst %/,%,$(dir $(file)))).$(basename $(notdir $(file))).$(task))))$(FORMAL_TASKS)
FORMAL_ORDER = $(filter $(FORMAL_TASKS),$(FIRST_FORMAL)) $(filter-out $(FIRST_FORMAL),$(FORMAL_TASKS))

.PHONY: formal formal-tasks

# The tasks run FORMAL_JOBS at a time (one per core, each solver is
# single-threaded), longest first, in a make of their own outside the job
# slots of an outer make -j. A task gets FORMAL_TIMEOUT seconds, but never
# more than is left of FORMAL_DEADLINE after the target started. A proof
# stopped either way is undecided and fails.
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@date +%s > $(FORMAL_DIR)/start
	-@MAKEFLAGS= $(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-tasks BUILD=$(BUILD) \
	    SBY=$(SBY) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_DEADLINE=$(FORMAL_DEADLINE) \
	    FORMAL_TASKS="$(FORMAL_TASKS)"
	@$(PYTHON) dv/results.py formal --dir $(FORMAL_DIR) --known-list $(KNOWN_ISSUES) $(FORMAL_TASKS)

# The task list asks SymbiYosys for the tasks of every file, so it is
# expanded only when formal-tasks is built and not each time make starts.
.SECONDEXPANSION:
formal-tasks: $$(addprefix formal-task-,$$(FORMAL_ORDER))

formal-task-%:
	@set -- $(subst ., ,$*); unit=$$1 name=$$2 task=$$3; \
	work=$(abspath $(FORMAL_DIR))/$*; result=$(FORMAL_DIR)/$*.result; \
	left=$$(( $(FORMAL_DEADLINE) - $$(date +%s) + $$(cat $(FORMAL_DIR)/start) )); \
	limit=$$(( left < $(FORMAL_TIMEOUT) ? left : $(FORMAL_TIMEOUT) )); \
	if [ $$limit -lt 5 ]; then echo "NOT_STARTED 0 0" > $$result; exit 0; fi; \
	SECONDS=0; \
	(cd formal/$$unit && timeout -k 10 $$limit $(SBY) -f -d $$work $$name.sby \
	    $$(test $$task = default || echo $$task)) > $$work.log 2>&1; rc=$$?; \
	status=$$(awk '{print $$1; exit}' $$work/status 2>/dev/null); \
	if [ $$rc = 124 -o $$rc = 137 ]; then status=TIMEOUT; \
	elif [ $$rc != 0 -a "$$status" = PASS ]; then status=ERROR; fi; \
	echo "$${status:-ERROR} $$SECONDS $$limit" > $$result
