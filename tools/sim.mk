POPPY     ?= poppy
POPPY_FLAGS ?=
VERILATOR ?= verilator
TIMESCALE := 1ns/1ps

# STOP_AT_ERROR=1 ends a Poppy run at its first error, so that a mutant run
# stops at the assertion that kills it. Verilator stops there by default.
ifdef STOP_AT_ERROR
POPPY_FLAGS += --stop-after-errors 1
endif

COCOTB_SHARE  = $(shell cocotb-config --share)
COCOTB_LIBDIR = $(shell cocotb-config --lib-dir)

# cocotb finds the test module, the toplevel and its Python through these.
# A failed cocotb test does not change the simulator's exit status, so the
# results file is read afterwards by dv/results.py.
COCOTB_ENV = \
    COCOTB_TEST_MODULES=$(TEST_MODULE) \
    COCOTB_TOPLEVEL=$(TOPLEVEL) \
    COCOTB_RESULTS_FILE=$(abspath $(RUN_DIR))/results.xml \
    COCOTB_RANDOM_SEED=$(SEED) \
    $(if $(TEST_FILTER),COCOTB_TEST_FILTER='$(TEST_FILTER)') \
    COCOTB_ANSI_OUTPUT=0 \
    SKD_DEFINES="$(DEFINES)" \
    PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
    GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
    PYTHONPATH=$(abspath $(TEST_DIR)):$(abspath dv/lib):$(abspath dv/model) \
    PYTHONDONTWRITEBYTECODE=1

SIM_SOURCES = $(addprefix +incdir+,$(INCDIRS)) $(addprefix -D,$(DEFINES)) \
    $(addprefix -G,$(PARAMS)) $(addprefix -f ,$(FILELISTS)) $(SOURCES) $(CHECKERS)

.PHONY: sim-run cov-run coverage-report

# PREPARE=1 makes only the files that a run depends on.
ifdef PREPARE
sim-run cov-run: ; @:
else

# POPPY
# --two-state=random:SEED starts every flop and memory of the listed modules
# from a drawn value instead of X. The assertions of bound checkers stay on.
# An assertion or $error prints "ERROR: file:line: text" and then a line
# "Time: T Scope: S" in precision units (ps), from which errors.txt is made.
sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "$(RUN_LABEL): simulating"
	@$(COCOTB_ENV) timeout $(TIMEOUT) $(POPPY) sim --timescale $(TIMESCALE) \
	    --top $(TOPLEVEL) $(SIM_SOURCES) --seed $(SEED) $(POPPY_FLAGS) \
	    $(if $(strip $(RANDOM_START)),--two-state=random:$(SEED) \
	        $(addprefix --two-state-module ,$(RANDOM_START))) \
	    -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	    > $(RUN_DIR)/sim.log 2>&1; echo $$? > $(RUN_DIR)/sim.rc
	@awk '/^(ERROR|FATAL): / { text = $$0; next } \
	    text != "" && /^ +Time: / { print $$2, text; text = "" }' \
	    $(RUN_DIR)/sim.log > $(RUN_DIR)/errors.txt

# VERILATOR
# The model is split into small files and compiled at -O2 (-O0 for the code
# that runs once), because a large unit otherwise spends minutes in one file
# at the default -Os. Only the signals of dv/verilator/TOPLEVEL.vlt are
# public, because a model with every signal public runs at half the speed.
# Line coverage in Verilator also counts each branch of an if or case, which
# verilator_coverage reports as branch coverage.
VERILATOR_FLAGS = --cc --exe --vpi --public-params dv/verilator/$(TOPLEVEL).vlt --prefix Vtop -o Vtop \
    --top-module $(TOPLEVEL) --timescale $(TIMESCALE) --assert \
    --coverage-line --coverage-user -x-assign unique -x-initial unique --output-split 4000 \
    -Wno-fatal \
    -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBDIR) -L$(COCOTB_LIBDIR) -lcocotbvpi_verilator"
VERILATOR_OPT = OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Every model compiles the same runtime library, so ccache, where present,
# keeps one copy of it in build/ccache.
VERILATOR_CACHE = $(if $(shell command -v ccache),CCACHE_DIR=$(abspath $(BUILD))/ccache OBJCACHE=ccache)

# +verilator+rand+reset+2 starts every variable of the model from a value
# drawn from +verilator+seed, checkers and memories included, where the
# simulator of record draws only the modules of RANDOM_START.

# Runs with the same toplevel, command line and source contents share one
# model in build/cov/models, built once under a lock, so the split runs of a
# variant and the top-level suites of one build use one model. The key is
# taken when the run starts, after its generated sources are made, and
# covers the contents of rtl/, the checkers, the public lists and the
# suite's own sources, so an edited file gives a new model.
cov-run:
	@rm -rf $(RUN_DIR)/results.xml $(RUN_DIR)/sim.rc $(RUN_DIR)/coverage.dat && mkdir -p $(RUN_DIR)
	@key=$$({ echo '$(TOPLEVEL) $(SIM_SOURCES) $(VERILATOR_FLAGS) $(VERILATOR_OPT)'; \
	        find rtl dv/checkers dv/verilator -type f | sort | xargs cat; cat $(SOURCES); } | md5sum | cut -c1-12); \
	model=$(BUILD)/cov/models/$$key; mkdir -p $$model; \
	echo "$(RUN_LABEL): Verilator model $$model"; \
	if flock $$model/.lock $(SHELL) -c ' \
	        test -f '$$model'/built && exit 0; \
	        rm -rf '$$model'/obj; \
	        SECONDS=0; \
	        $(VERILATOR) $(VERILATOR_FLAGS) -Mdir '$$model'/obj $(SIM_SOURCES) \
	            $(COCOTB_SHARE)/lib/verilator/verilator.cpp > '$$model'/build.log 2>&1 && \
	        $(VERILATOR_CACHE) $(MAKE) -s -j$(shell nproc) -C '$$model'/obj -f Vtop.mk $(VERILATOR_OPT) \
	            >> '$$model'/build.log 2>&1 && \
	        echo "$(RUN_LABEL): model built in $$SECONDS s" && touch '$$model'/built'; then \
	    $(COCOTB_ENV) timeout $(TIMEOUT) $$model/obj/Vtop +verilator+seed+$(SEED) \
	        +verilator+rand+reset+2 +verilator+coverage+file+$(abspath $(RUN_DIR))/coverage.dat \
	        > $(RUN_DIR)/sim.log 2>&1; echo $$? > $(RUN_DIR)/sim.rc; \
	else echo "$(RUN_LABEL): build failed, see $$model/build.log"; fi
	@sed -n 's/^\[\([0-9]*\)\] \(%Error: .*\)/\1 \2/p' $(RUN_DIR)/sim.log \
	    > $(RUN_DIR)/errors.txt 2>/dev/null || true

endif

# Only points in the design's own files count, so checkers and testbench
# files are dropped from the merged counts. The exclusions are applied when
# the figures are taken.
coverage-report:
	@rm -rf $(BUILD)/cov/annotated && mkdir -p $(BUILD)/cov/annotated
	@test -n "$(wildcard $(BUILD)/cov/*/*/coverage.dat)" || { echo "coverage: no counts"; exit 1; }
	@verilator_coverage --write $(BUILD)/cov/all.dat $(wildcard $(BUILD)/cov/*/*/coverage.dat)
	@LC_ALL=C grep -a -e '^#' -e $$'\x01f\x02rtl/' $(BUILD)/cov/all.dat > $(BUILD)/cov/merged.dat
	@verilator_coverage --annotate $(BUILD)/cov/annotated $(BUILD)/cov/merged.dat
