SHELL        := bash
BUILD        := build
KNOWN_ISSUES := doc/known_issues.rst
MODE         ?= sim
SEED         ?= 1
PYTHON       ?= python3

UNIT_SUITES := $(sort $(patsubst dv/unit/%/suite.mk,%,$(wildcard dv/unit/*/suite.mk)))
TOP_SUITES  := $(sort $(patsubst dv/top/%/suite.mk,%,$(wildcard dv/top/*/suite.mk)))
SUITES      := $(addprefix unit-,$(UNIT_SUITES)) $(addprefix top-,$(TOP_SUITES))

.PHONY: help test coverage lint elab formal mutants suite run-one lint-files FORCE

# BUILDS
DESIGN_TOP    := skd_gnssdo
DESIGN_FILES  := rtl/skd_gnssdo.f
MACRO_FILES   := rtl/macros/skd_macros.f
MACRO_DEFINE  := SKD_RAM_MACROS
BUILDS        := large small
BUILD_large   := N_IN=16 N_OUT=8 N_TAU=17
BUILD_small   := N_IN=4 N_OUT=2 N_TAU=11

# LIBRARY BLOCKS
# The shared blocks are also linted on their own, at sizes that tile the
# macros in both directions.
LIBRARY_FILES := rtl/common/skd_common.f
LIBRARY_TOPS  := skd_fifo skd_ram_1rw skd_ram_1r1w skd_event_counter
LIBRARY_PARAMS_skd_fifo          := WIDTH=8 DEPTH=16
LIBRARY_PARAMS_skd_ram_1rw       := DEPTH=4608 WIDTH=80 ADDR_W=13
LIBRARY_PARAMS_skd_ram_1r1w      := DEPTH=300 WIDTH=100 ADDR_W=9
LIBRARY_PARAMS_skd_event_counter := WIDTH=32 STEP_W=6

help:
	@echo "targets: test coverage lint elab formal mutants unit-NAME top-NAME long-NAME"
	@echo "suites: $(SUITES)"

# SUITES
# Each suite runs in a make of its own, so that the variables of one
# suite.mk never reach another.
unit-%:
	+@$(MAKE) --no-print-directory suite SUITE=$@ SUITE_DIR=dv/unit/$*

top-%:
	+@$(MAKE) --no-print-directory suite SUITE=$@ SUITE_DIR=dv/top/$*

# Long runs outside CI (500-epoch and full calibration cases).
long-%:
	+@$(MAKE) --no-print-directory suite SUITE=$@ SUITE_DIR=dv/top/$*/long

test:
	@rm -rf $(BUILD)/sim/*/*/counts $(BUILD)/sim/*/variants
	-+@$(MAKE) --no-print-directory -k -O $(SUITES) MODE=sim
	@$(PYTHON) dv/results.py total --dir $(BUILD)/sim $(SUITES)

# The figures are taken over rtl/ less the exclusions, each of which has its
# reason in the exclusions file. A figure under the target fails the run
# unless doc/known_issues.rst names it (coverage/lines, coverage/branches).
COVERAGE_TARGET     := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.rst

coverage:
	@rm -rf $(BUILD)/cov/*/*/counts $(BUILD)/cov/*/*/coverage.dat $(BUILD)/cov/*/variants \
	    $(BUILD)/cov/models
	-+@$(MAKE) --no-print-directory -k -O $(SUITES) MODE=cov COV_SHARED=1
	@status=0; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	$(PYTHON) dv/results.py coverage --data $(BUILD)/cov/merged.dat --target $(COVERAGE_TARGET) \
	    --exclusions $(COVERAGE_EXCLUSIONS) --known-list $(KNOWN_ISSUES) || status=1; \
	$(PYTHON) dv/results.py total --dir $(BUILD)/cov $(SUITES) || status=1; \
	exit $$status

# Each row of dv/mutants/mutants.rst is applied to its own copy of the tree.
mutants:
	@$(PYTHON) dv/mutants/run.py

# Every committed RTL file is in the design's file list, and every file
# there exists.
lint-files:
	@listed=$$(cat $(DESIGN_FILES) $$(sed -n 's/^-f //p' $(DESIGN_FILES)) \
	    | grep -v -e '^[-+]' -e '^//' -e '^$$' | sort -u); \
	tracked=$$(git ls-files 'rtl/*.v' | grep -v '^rtl/macros/' | sort); \
	unlisted=$$(comm -13 <(echo "$$listed") <(echo "$$tracked")); \
	absent=$$(for file in $$listed; do test -f $$file || echo $$file; done); \
	test -z "$$unlisted" || echo "not in $(DESIGN_FILES): $$unlisted"; \
	test -z "$$absent" || echo "listed but absent: $$absent"; \
	test -z "$$unlisted$$absent"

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

# Variants are targets of their own, so that make -j runs them in parallel.
SUITE_VARIANTS := $(or $(VARIANTS),default)

suite: $(addprefix variant-,$(SUITE_VARIANTS))

$(SUITE_BUILD)/variants: FORCE
	@mkdir -p $(SUITE_BUILD)
	@echo "$(SUITE_VARIANTS)" > $@

variant-%: $(SUITE_BUILD)/variants
	+@$(MAKE) --no-print-directory run-one SUITE=$(SUITE) SUITE_DIR=$(SUITE_DIR) \
	    VARIANT=$(filter-out default,$*)

FORCE:

run-one: $(MODE)-run
	@$(PYTHON) dv/results.py run --dir $(RUN_DIR) --name $(RUN_NAME) \
	    --known "$(KNOWN_FAIL)" --known-list $(KNOWN_ISSUES) $(if $(filter cov,$(MODE)),--build coverage)
endif

include $(sort $(wildcard tools/*.mk))
include ucode/ucode.mk
