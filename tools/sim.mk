POPPY     ?= poppy
VERILATOR ?= verilator
TIMESCALE := 1ns/1ps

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
    $(if $(TESTCASE),COCOTB_TEST_FILTER="$(TESTCASE)") \
    COCOTB_ANSI_OUTPUT=0 \
    SKD_DEFINES="$(DEFINES)" \
    PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
    GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
    PYTHONPATH=$(abspath $(TEST_DIR)):$(abspath dv/lib):$(abspath dv/model) \
    PYTHONDONTWRITEBYTECODE=1

SIM_SOURCES = $(addprefix +incdir+,$(INCDIRS)) $(addprefix -D,$(DEFINES)) \
    $(addprefix -G,$(PARAMS)) $(addprefix -f ,$(FILELISTS)) $(SOURCES) $(CHECKERS)

.PHONY: sim-run cov-run coverage-report

# POPPY
# --two-state=random:SEED starts every flop and memory of the listed modules
# from a drawn value instead of X. The assertions of bound checkers stay on.
# An assertion or $error prints "ERROR: file:line: text" and then a line
# "Time: T Scope: S" in precision units (ps), from which errors.txt is made.
sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "$(RUN_NAME): simulating"
	@$(COCOTB_ENV) timeout $(TIMEOUT) $(POPPY) sim --timescale $(TIMESCALE) \
	    --top $(TOPLEVEL) $(SIM_SOURCES) --seed $(SEED) \
	    $(if $(strip $(RANDOM_START)),--two-state=random:$(SEED) \
	        $(addprefix --two-state-module ,$(RANDOM_START))) \
	    -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	    > $(RUN_DIR)/sim.log 2>&1; echo $$? > $(RUN_DIR)/sim.rc
	@awk '/^(ERROR|FATAL): / { text = $$0; next } \
	    text != "" && /^ +Time: / { print $$2, text; text = "" }' \
	    $(RUN_DIR)/sim.log > $(RUN_DIR)/errors.txt

# VERILATOR
# The model is split into small files and compiled at -O1, because a large
# unit otherwise spends minutes in one file at the default -Os.
# Line coverage in Verilator also counts each branch of an if or case, which
# verilator_coverage reports as branch coverage.
VERILATOR_FLAGS = --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop \
    --top-module $(TOPLEVEL) --timescale $(TIMESCALE) --assert \
    --coverage-line --coverage-user -x-assign unique -x-initial unique --output-split 4000 \
    -Wno-fatal \
    -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBDIR) -L$(COCOTB_LIBDIR) -lcocotbvpi_verilator"

cov-run:
	@rm -rf $(RUN_DIR)/results.xml $(RUN_DIR)/sim.rc $(RUN_DIR)/coverage.dat && mkdir -p $(RUN_DIR)
	@echo "$(RUN_NAME): building for coverage"
	@if $(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(RUN_DIR)/obj $(SIM_SOURCES) \
	        $(COCOTB_SHARE)/lib/verilator/verilator.cpp > $(RUN_DIR)/build.log 2>&1 && \
	    $(MAKE) -s -j$(shell nproc) -C $(RUN_DIR)/obj -f Vtop.mk OPT_FAST=-O1 >> $(RUN_DIR)/build.log 2>&1; then \
	    $(COCOTB_ENV) timeout $(TIMEOUT) $(RUN_DIR)/obj/Vtop +verilator+seed+$(SEED) \
	        +verilator+rand+reset+2 +verilator+coverage+file+$(RUN_DIR)/coverage.dat \
	        > $(RUN_DIR)/sim.log 2>&1; echo $$? > $(RUN_DIR)/sim.rc; \
	else echo "$(RUN_NAME): build failed, see $(RUN_DIR)/build.log"; fi
	@sed -n 's/^\[\([0-9]*\)\] \(%Error: .*\)/\1 \2/p' $(RUN_DIR)/sim.log \
	    > $(RUN_DIR)/errors.txt 2>/dev/null || true

# Only points in the design's own files count. Checkers, testbench files and
# macro models are dropped from the merged counts before the report.
coverage-report:
	@rm -rf $(BUILD)/cov/annotated && mkdir -p $(BUILD)/cov/annotated
	@verilator_coverage --write $(BUILD)/cov/all.dat $(wildcard $(BUILD)/cov/*/*/coverage.dat)
	@LC_ALL=C grep -a -e '^#' -e $$'\x01f\x02rtl/' $(BUILD)/cov/all.dat \
	    | LC_ALL=C grep -a -v $$'\x01f\x02rtl/macros/' > $(BUILD)/cov/merged.dat
	@verilator_coverage --annotate $(BUILD)/cov/annotated $(BUILD)/cov/merged.dat
