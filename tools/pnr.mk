# Layout of every unit of the large build, and of each build whole:
# synthesis with gatesyn, the OpenROAD flow scripts run by laypnr, and
# eqcheck of each routed netlist against its RTL. Outside CI.
LAYPNR   ?= laypnr
EQCHECK  ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow

PNR_DIR     = $(BUILD)/pnr
PNR_BUILD   = large
PNR_CONFIG  = syn/config.mk
PNR_CORES  ?= 2
PNR_JOBS   ?= 3
PNR_EQ_WALL ?= 1800
PNR_TOP_CORES ?= 6

# Smallest first, so that the flow is proven early.
PNR_UNITS ?= skd_csr skd_ens skd_avar skd_pm skd_dnl skd_srv skd_gref skd_alu \
             skd_lbk skd_tod skd_tsc skd_twt

# WHOLE BUILDS
# A build laid out whole goes to build/pnr/top-BUILD with the top as its
# design, flat from synthesis on, and is proved in one job.
PNR_TOPS = $(addprefix top-,$(BUILDS))
PNR_STEPS = $(PNR_UNITS) $(PNR_TOPS)
pnr_design = $(if $(filter top-%,$1),$(DESIGN_TOP),$1)
pnr_cores = $(if $(filter top-%,$1),$(PNR_TOP_CORES),$(PNR_CORES))

# The flow's stages, not the synthesis step, are timed; 1_2_yosys.v is
# only a copy of the netlist.
PNR_FLOW = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)/$*/flow) \
    OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(call pnr_cores,$*) \
    DESIGN_NAME=$(call pnr_design,$*) \
    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth/$(call pnr_design,$*).v)

.PHONY: pnr pnr-units $(addprefix pnr-,$(PNR_STEPS)) $(addprefix pnr-synth-,$(PNR_STEPS)) \
    $(addprefix pnr-flow-,$(PNR_STEPS)) $(addprefix pnr-eq-,$(PNR_STEPS))

pnr:
	-+@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units
	@$(PYTHON) tools/pnr_summary.py --dir $(PNR_DIR) $(PNR_UNITS) | tee $(PNR_DIR)/summary.txt; \
	    exit $${PIPESTATUS[0]}

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	+@$(MAKE) --no-print-directory pnr-synth-$*
	+@$(MAKE) --no-print-directory pnr-flow-$*
	+@$(MAKE) --no-print-directory pnr-eq-$*

# A whole build gives its own summary, and a failed step still leaves the
# summary to say which.
$(addprefix pnr-,$(PNR_TOPS)): pnr-%:
	-+@$(MAKE) --no-print-directory pnr-synth-$* && $(MAKE) --no-print-directory pnr-flow-$* \
	    && $(MAKE) --no-print-directory pnr-eq-$*
	@$(PYTHON) tools/pnr_summary.py --dir $(PNR_DIR) --title "Layout of the $(patsubst top-%,%,$*) build whole" \
	    $*=$(DESIGN_TOP) | tee $(PNR_DIR)/$*/summary.txt; exit $${PIPESTATUS[0]}

# SYNTHESIS
# One unit as its own top, at the parameters of its instance in the large
# build, or a whole build at its own, with the inner stages kept for the
# equivalence check.
pnr_params = $(if $(filter top-%,$1),echo "$(BUILD_$(patsubst top-%,%,$1))",\
    $(PYTHON) syn/unit_params.py --top rtl/top/$(DESIGN_TOP).v --unit $1 $(BUILD_$(PNR_BUILD)))

$(addprefix pnr-synth-,$(PNR_STEPS)): pnr-synth-%:
	@rm -rf $(PNR_DIR)/$*/synth && mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr: $* synthesis"
	@params="$$($(call pnr_params,$*))" || { echo "$$params"; exit 1; }; \
	SECONDS=0; \
	SYNTH_TOP=$(call pnr_design,$*) SYNTH_OUT=$(PNR_DIR)/$*/synth SYNTH_THREADS=$(call pnr_cores,$*) \
	SYNTH_FILE_LISTS="$(DESIGN_FILES)" SYNTH_DEFINES="$(MACRO_DEFINE)" \
	SYNTH_PARAMS="$${params:-none}" SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_MEMORY_BITS=$(SYNTH_MEMORY_BITS) SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_STAGES=$(PNR_DIR)/$*/synth/stages \
	$(GATESYN) tools/synth.tcl > $(PNR_DIR)/$*/synth/reports.txt 2> $(PNR_DIR)/$*/synth/synth.log; \
	rc=$$?; echo $$rc > $(PNR_DIR)/$*/synth/synth.rc; echo $$SECONDS > $(PNR_DIR)/$*/synth/synth.seconds; \
	echo "$$params" > $(PNR_DIR)/$*/synth/params.txt; \
	test $$rc = 0 || { echo "pnr: $* synthesis failed, log in $(PNR_DIR)/$*/synth/synth.log"; exit 1; }

# LAYOUT
$(addprefix pnr-flow-,$(PNR_STEPS)): pnr-flow-%:
	@rm -rf $(PNR_DIR)/$*/flow && mkdir -p $(PNR_DIR)/$*/flow
	@echo "pnr: $* layout, log in $(PNR_DIR)/$*/flow/flow.log"
	@SECONDS=0; \
	$(PNR_FLOW) finish > $(PNR_DIR)/$*/flow/flow.log 2>&1; \
	rc=$$?; echo $$rc > $(PNR_DIR)/$*/flow/flow.rc; echo $$SECONDS > $(PNR_DIR)/$*/flow/flow.seconds; \
	test $$rc = 0 || { echo "pnr: $* layout failed"; \
	    grep -h -m 5 -E '^(\[ERROR|Error)' $(PNR_DIR)/$*/flow/flow.log || tail -5 $(PNR_DIR)/$*/flow/flow.log; \
	    exit 1; }

# EQUIVALENCE
# The routed netlist against a reference written from the RTL, with the
# macros compared at their pins and the synthesis stages as hints. Both
# start from the reset, because registers without one (data paths) may
# power up in states that the RTL never reaches. An x of the RTL (a read
# past the end of an array, for one) may take any value in the netlist, as
# in synthesis; the findings file of the reference lists each. eqcheck runs in the folder
# of the job with its inputs one folder below, and only exit 0 is a proof.
PNR_EQ_LIBS = $(subst $(space),$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))
space := $(subst ,, )
comma := ,

$(addprefix pnr-eq-,$(PNR_STEPS)): pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	@echo "pnr: $* equivalence, log in $(PNR_DIR)/$*/eq/eq.log"
	@test -f $(PNR_DIR)/$*/flow/results/asap7/$(call pnr_design,$*)/base/6_final.v \
	    || { echo "pnr: $* has no routed netlist"; exit 1; }
	@cp $(PNR_DIR)/$*/flow/results/asap7/$(call pnr_design,$*)/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@SECONDS=0; \
	$(GATESYN) ref --top $(call pnr_design,$*) $(addprefix --lib ,$(SYNTH_LIBS)) -f $(DESIGN_FILES) -D $(MACRO_DEFINE) \
	    $(addprefix -G ,$(shell cat $(PNR_DIR)/$*/synth/params.txt)) \
	    -o $(PNR_DIR)/$*/eq/in/ref.v --findings $(PNR_DIR)/$*/eq/findings.txt \
	    > $(PNR_DIR)/$*/eq/ref.log 2>&1 \
	    || { echo "pnr: $* reference failed, log in $(PNR_DIR)/$*/eq/ref.log"; exit 1; }; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call pnr_design,$*)'"; \
	  echo "verilog_design2_top: '$(call pnr_design,$*)'"; \
	  echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {rst: 1}"; \
	  echo "reset_cycles: 1"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; } > $(PNR_DIR)/$*/eq/job.yaml; \
	cd $$(realpath $(PNR_DIR)/$*/eq) && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	rc=$$?; echo $$rc > eq.rc; echo $$SECONDS > eq.seconds; \
	test $$rc = 0 || { echo "pnr: $* equivalence exit $$rc"; tail -5 eq.log; exit 1; }
