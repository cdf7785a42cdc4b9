# Lint, test and build targets of the Skiddaw-GNSSDO block.
BUILD        := build
KNOWN_ISSUES := doc/known_issues.rst
MODE         ?= sim
SEED         ?= 1
PYTHON       ?= python3

UNIT_SUITES := $(sort $(patsubst dv/unit/%/suite.mk,%,$(wildcard dv/unit/*/suite.mk)))
TOP_SUITES  := $(sort $(patsubst dv/top/%/suite.mk,%,$(wildcard dv/top/*/suite.mk)))
SUITES      := $(addprefix unit-,$(UNIT_SUITES)) $(addprefix top-,$(TOP_SUITES))

.PHONY: help test coverage lint elab mutants suite run-one

help:
	@echo "targets: test coverage lint elab mutants unit-NAME top-NAME"
	@echo "suites: $(SUITES)"

# SUITES
# Each suite runs in a make of its own, so that the variables of one
# suite.mk never reach another.
unit-%:
	+@$(MAKE) --no-print-directory suite SUITE=$@ SUITE_DIR=dv/unit/$*

top-%:
	+@$(MAKE) --no-print-directory suite SUITE=$@ SUITE_DIR=dv/top/$*

test:
	@rm -rf $(BUILD)/sim/*/*/counts $(BUILD)/sim/*/variants
	-+@$(MAKE) --no-print-directory -k -O $(SUITES) MODE=sim
	@$(PYTHON) dv/results.py total --dir $(BUILD)/sim $(SUITES)

coverage:
	@rm -rf $(BUILD)/cov/*/*/counts $(BUILD)/cov/*/variants
	-+@$(MAKE) --no-print-directory -k -O $(SUITES) MODE=cov
	@$(PYTHON) dv/results.py total --dir $(BUILD)/cov $(SUITES)
	+@$(MAKE) --no-print-directory coverage-report

ifdef SUITE_DIR
TOPLEVEL     :=
SOURCES      :=
FILELISTS    :=
CHECKERS     :=
PARAMS       :=
DEFINES      :=
INCDIRS      := rtl/include
KNOWN_FAIL   :=
VARIANTS     :=
TIMEOUT      := 600
TEST_DIR     := $(SUITE_DIR)
TEST_MODULE   = test_$(notdir $(SUITE_DIR))
RANDOM_START  = $(TOPLEVEL)
include $(SUITE_DIR)/suite.mk

SUITE_BUILD := $(BUILD)/$(MODE)/$(SUITE)
RUN_NAME    := $(SUITE)$(if $(VARIANT),.$(VARIANT))
RUN_DIR     := $(SUITE_BUILD)/$(or $(VARIANT),default)

suite:
	@mkdir -p $(SUITE_BUILD)
	@echo "$(or $(VARIANTS),default)" > $(SUITE_BUILD)/variants
	+@status=0; for variant in $(or $(VARIANTS),default); do \
	    $(MAKE) --no-print-directory run-one SUITE=$(SUITE) SUITE_DIR=$(SUITE_DIR) \
	        VARIANT=$$(test $$variant = default || echo $$variant) || status=1; \
	done; exit $$status

run-one: $(MODE)-run
	@$(PYTHON) dv/results.py run --dir $(RUN_DIR) --name $(RUN_NAME) \
	    --known "$(KNOWN_FAIL)" --known-list $(KNOWN_ISSUES)
endif

include $(sort $(wildcard tools/*.mk))
