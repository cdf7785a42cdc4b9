SHELL        := bash
BUILD        := build
KNOWN_ISSUES := doc/known_issues.rst
MODE         ?= sim
SEED         ?= 1
PYTHON       ?= python3

UNIT_SUITES := $(sort $(patsubst dv/unit/%/suite.mk,%,$(wildcard dv/unit/*/suite.mk)))
TOP_SUITES  := $(sort $(patsubst dv/top/%/suite.mk,%,$(wildcard dv/top/*/suite.mk)))
ALL_SUITES  := $(addprefix unit-,$(UNIT_SUITES)) $(addprefix top-,$(TOP_SUITES))

# The suites with the longest runs start first, so that make -j does not
# end on one of them while the other cores wait. The ensemble-time case of
# top-stat_ensemble, the statistical cases of the fiber unit and the unit
# suites that run in one piece (tod, gref) have the longest single runs.
FIRST_SUITES := top-stat_ensemble unit-twt_stat top-fiber unit-tod top-ens_reset top-interval \
    top-stat_allan unit-lbk unit-twt unit-twt_port \
    unit-gref top-ref top-stat_servo top-loop unit-ens unit-alu top-axil top-wrap \
    top-reset_cycle unit-srv top-time top-cal top-stamp unit-avar unit-pm unit-dnl unit-tsc \
    top-phase top-lbk
SUITES := $(foreach suite,$(FIRST_SUITES),$(filter $(suite),$(ALL_SUITES))) \
    $(filter-out $(FIRST_SUITES),$(filter top-%,$(ALL_SUITES))) \
    $(filter-out $(FIRST_SUITES) top-%,$(ALL_SUITES))

# The proof tasks of make formal start in this order, longest first, and the
# tasks not named here (each under 15 s) follow.
FIRST_FORMAL := dnl.dnl_mono.written tsc.merge.once tod.tod_inc.prove dnl.dnl_mono.multiply \
    dnl.dnl_mono.range dnl.dnl_mono.order tod.tod_counter.default tsc.merge.order \
    dnl.dnl_scale.scale_same

.PHONY: help test coverage record suite-runs record-runs lint elab formal formal-planted mutants \
    suite run-one lint-files FORCE

# BUILDS
DESIGN_TOP    := skd_gnssdo
DESIGN_FILES  := rtl/skd_gnssdo.f
MACRO_FILES   := rtl/macros/skd_macros.f
MACRO_DEFINE  := SKD_RAM_MACROS
BUILDS        := large small
BUILD_large   := N_IN=16 N_OUT=8 N_TAU=17 N_FIB=4
BUILD_small   := N_IN=4 N_OUT=2 N_TAU=11 N_FIB=2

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
	@echo "targets: test coverage record lint elab formal formal-planted mutants"
	@echo "         unit-NAME top-NAME long-NAME"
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

# CI RUNS
# Every suite runs once under Verilator with coverage and assertions on, from
# random state, and make test and make coverage read the same runs. The
# simulator of record runs RECORD_SUITES in CI, for the checks that need four
# states ($isunknown on the RAM wrappers and the multiplier) and for the
# top-level checkers under the simulator of record on each build. make record
# runs every suite there, outside CI.
RECORD_SUITES := top-smoke unit-ram_1rw unit-ram_1r1w unit-alu

suite-runs:
	@rm -rf $(BUILD)/cov/*/*/counts $(BUILD)/cov/*/*/coverage.dat $(BUILD)/cov/*/variants \
	    $(BUILD)/cov/*/*.runs
	-+@$(MAKE) --no-print-directory -k -O $(SUITES) MODE=cov

record-runs:
	@rm -rf $(BUILD)/sim/*/*/counts $(BUILD)/sim/*/variants $(BUILD)/sim/*/*.runs
	-+@$(MAKE) --no-print-directory -k -O $(RECORD_SUITES) MODE=sim

# The closing count is also kept in build/total.txt, for .ci/run.
test: suite-runs record-runs
	@$(PYTHON) dv/results.py total $(addprefix $(BUILD)/cov/,$(SUITES)) \
	    $(addprefix $(BUILD)/sim/,$(RECORD_SUITES)) | tee $(BUILD)/total.txt; \
	    exit $${PIPESTATUS[0]}

record:
	@rm -rf $(BUILD)/sim/*/*/counts $(BUILD)/sim/*/variants $(BUILD)/sim/*/*.runs
	-+@$(MAKE) --no-print-directory -k -O $(SUITES) MODE=sim
	@$(PYTHON) dv/results.py total $(addprefix $(BUILD)/sim/,$(SUITES))

# The figures are taken over rtl/ less the exclusions, each of which has its
# reason in the exclusions file. A figure under the target fails the run
# unless doc/known_issues.rst names it (coverage/lines, coverage/branches).
COVERAGE_TARGET     := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.rst

coverage: suite-runs
	@status=0; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	$(PYTHON) dv/results.py coverage --data $(BUILD)/cov/merged.dat --target $(COVERAGE_TARGET) \
	    --exclusions $(COVERAGE_EXCLUSIONS) --known-list $(KNOWN_ISSUES) || status=1; \
	exit $$status

# Each row of dv/mutants/mutants.rst is applied to its own copy of the tree.
mutants:
	@$(PYTHON) dv/mutants/run.py

# Each row of formal/planted.rst is planted in its own copy of the tree, and
# the copy's make formal must fail on a counterexample in the row's task.
formal-planted:
	@$(PYTHON) formal/planted.py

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
SPLIT        :=
TIMEOUT      := 600
TEST_DIR     := $(SUITE_DIR)
TEST_MODULE   = test_$(notdir $(SUITE_DIR))
RANDOM_START  = $(TOPLEVEL)
include $(SUITE_DIR)/suite.mk

SUITE_BUILD := $(BUILD)/$(MODE)/$(SUITE)
VARIANT_DIR := $(SUITE_BUILD)/$(or $(VARIANT),default)
RUN_NAME    := $(SUITE)$(if $(VARIANT),.$(VARIANT))
RUN_LABEL   := $(RUN_NAME)$(if $(PART),.$(PART))
RUN_DIR     := $(VARIANT_DIR)$(if $(PART),.$(PART))

# Variants are targets of their own, so that make -j runs them in parallel.
SUITE_VARIANTS := $(or $(VARIANTS),default)

suite: $(addprefix variant-,$(SUITE_VARIANTS))

$(SUITE_BUILD)/variants: FORCE
	@mkdir -p $(SUITE_BUILD)
	@echo "$(SUITE_VARIANTS)" > $@

variant-%: $(SUITE_BUILD)/variants
	+@$(MAKE) --no-print-directory variant-runs SUITE=$(SUITE) SUITE_DIR=$(SUITE_DIR) \
	    VARIANT=$(filter-out default,$*)

# SPLIT RUNS
# The tests named in SPLIT, or in SPLIT_NAME for the variant NAME, each run
# on their own, and the other tests of the variant together in one more run
# (PART=rest), so that make -j spreads a long variant over several cores.
# SPLIT := each runs every test of the variant on its own. A TESTCASE from
# the command line runs the variant whole. The runs of a variant are listed
# in VARIANT.runs beside it, where dv/results.py total finds them.
empty :=
space := $(empty) $(empty)
comma := ,
SPLIT_TESTS  = $(if $(TESTCASE),,$(strip $(or $(SPLIT_$(or $(VARIANT),default)),$(SPLIT))))
TEST_FILES   = $(addprefix $(TEST_DIR)/,$(addsuffix .py,$(subst $(comma), ,$(TEST_MODULE))))
SPLIT_NAMES  = $(if $(filter each,$(SPLIT_TESTS)),$(shell $(PYTHON) dv/results.py tests $(TEST_FILES)),$(SPLIT_TESTS))
PARTS        = $(if $(SPLIT_TESTS),$(SPLIT_NAMES) $(if $(filter each,$(SPLIT_TESTS)),,rest))
PART_FILTER  = $(if $(filter rest,$(PART)),^(?!.*\.($(subst $(space),|,$(SPLIT_NAMES)))$$),\.$(PART)$$)
TEST_FILTER  = $(or $(TESTCASE),$(if $(PART),$(PART_FILTER)))

.PHONY: variant-runs prepare

variant-runs: $(if $(PARTS),$(addprefix part-,$(PARTS)),run-one)

$(VARIANT_DIR).runs: FORCE
	@mkdir -p $(SUITE_BUILD)
	@echo "$(if $(PARTS),$(addprefix $(notdir $(VARIANT_DIR)).,$(PARTS)),$(notdir $(VARIANT_DIR)))" > $@

# The files that the runs of a variant share (a test ROM, for example) are
# made once before the parts start, so that two parts never write one file
# at the same time.
prepare: | $(VARIANT_DIR).runs
	+@$(MAKE) --no-print-directory $(MODE)-run PREPARE=1

part-%: prepare
	+@$(MAKE) --no-print-directory run-one PART=$*

run-one: | $(if $(PART),,$(VARIANT_DIR).runs)

FORCE:

run-one: $(MODE)-run
	@$(PYTHON) dv/results.py run --dir $(RUN_DIR) --name $(RUN_NAME) $(if $(PART),--part $(PART)) \
	    --known "$(KNOWN_FAIL)" --known-list $(KNOWN_ISSUES)
endif

include $(sort $(wildcard tools/*.mk))
include ucode/ucode.mk
-include formal/model/model.mk
