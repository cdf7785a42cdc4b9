LINT_LOG = $(BUILD)/lint

VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --quiet rtl/lint/verilator.vlt
SLANG_LINT     = slang -q -Wextra -Werror

.PHONY: lint lint-files

lint: lint-files $(addprefix lint-,$(BUILDS)) $(addprefix lint-library-,$(LIBRARY_TOPS))

# Each build of the top is read in its synthesis view, with macro models in
# place of the PDK macros.
$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build"
	@$(VERILATOR_LINT) --top-module $(DESIGN_TOP) $(addprefix -G,$(BUILD_$*)) \
	    -D$(MACRO_DEFINE) -f $(DESIGN_FILES) -f $(MACRO_FILES)
	@$(SLANG_LINT) --top $(DESIGN_TOP) $(addprefix -G ,$(BUILD_$*)) \
	    -D$(MACRO_DEFINE) -f $(DESIGN_FILES) -f $(MACRO_FILES)

# The library blocks, in both views.
lint-library-%:
	@echo "lint: $*"
	@$(VERILATOR_LINT) --top-module $* $(addprefix -G,$(LIBRARY_PARAMS_$*)) -f $(LIBRARY_FILES)
	@$(VERILATOR_LINT) --top-module $* $(addprefix -G,$(LIBRARY_PARAMS_$*)) \
	    -D$(MACRO_DEFINE) -f $(LIBRARY_FILES) -f $(MACRO_FILES)
	@$(SLANG_LINT) -f rtl/lint/slang_library.f --top $* $(addprefix -G ,$(LIBRARY_PARAMS_$*)) \
	    -f $(LIBRARY_FILES)
	@$(SLANG_LINT) -f rtl/lint/slang_library.f --top $* $(addprefix -G ,$(LIBRARY_PARAMS_$*)) \
	    -D$(MACRO_DEFINE) -f $(LIBRARY_FILES) -f $(MACRO_FILES)
