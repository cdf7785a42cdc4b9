# Synthesis at the slow corner with gatesyn, and setup timing of the result.
SYNTH_DIR      = $(BUILD)/synth
SYNTH_SDC      = syn/skd_gnssdo.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_FOCUS   ?=

# ASAP7 LIBRARIES
# RVT cells at the slow corner (SS, 0.63 V, 100 C), as the flow's WC corner,
# then every macro that the RAM wrappers can pick.
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   = $(ASAP7_DIR)/lib/NLDM
ASAP7_WC_CELLS  = AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACROS    = fakeram7_2048x39 fakeram_256x64 fakeram7_256x32 fakeram7_64x21 \
                  fakeregfile_64x64 fakeregfile_32x46
SYNTH_LIBS      = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(ASAP7_WC_CELLS)) \
                  $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))

# The flow's own list of cells that are not used.
SYNTH_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Arrays that no wrapper maps to a macro are built from flip-flops at any
# size; report_memories in the log lists them.
SYNTH_MEMORY_BITS = 1000000

.PHONY: synth $(addprefix synth-,$(BUILDS))

# The large build is the one of record; its summary is also copied to
# build/synth/summary.txt.
synth: synth-large
	@cp $(SYNTH_DIR)/large/summary.txt $(SYNTH_DIR)/summary.txt
	@cat $(SYNTH_DIR)/summary.txt

$(addprefix synth-,$(BUILDS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@echo "synth: $* build, log in $(SYNTH_DIR)/$*/synth.log"
	@SECONDS=0; \
	SYNTH_TOP=$(DESIGN_TOP) SYNTH_OUT=$(SYNTH_DIR)/$* SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_FILE_LISTS="$(DESIGN_FILES)" SYNTH_DEFINES="$(MACRO_DEFINE)" \
	SYNTH_PARAMS="$(BUILD_$*)" SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_MEMORY_BITS=$(SYNTH_MEMORY_BITS) SYNTH_SDC=$(SYNTH_SDC) SYNTH_FOCUS='$(SYNTH_FOCUS)' \
	$(GATESYN) tools/synth.tcl > $(SYNTH_DIR)/$*/reports.txt 2> $(SYNTH_DIR)/$*/synth.log; \
	echo $$? > $(SYNTH_DIR)/$*/synth.rc; echo $$SECONDS > $(SYNTH_DIR)/$*/synth.seconds
	@$(PYTHON) tools/synth_summary.py --name "$* build" --dir $(SYNTH_DIR)/$* \
	    $(if $(SYNTH_FOCUS),--focus '$(SYNTH_FOCUS)') \
	    > $(SYNTH_DIR)/$*/summary.txt || { cat $(SYNTH_DIR)/$*/summary.txt; exit 1; }
