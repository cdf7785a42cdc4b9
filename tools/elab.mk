GATESYN ?= gatesyn

# Only "generated-by:" and "Note:" lines, and warnings waived in
# tools/elab_waivers.txt, may remain in the output. Any other line, a
# non-zero exit or an empty output fails the check.
ELAB_RULES = --rules chip --no-latches

.PHONY: elab

elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-library-,$(LIBRARY_TOPS))

define elab_check
	@grep -v -e '^#' -e '^$$' tools/elab_waivers.txt | grep -v -q ' # .' \
	    && { echo "$(1): a waiver in tools/elab_waivers.txt has no reason"; exit 1; } || true
	@rc=$$(cat $(LINT_LOG)/$(1).rc); \
	grep -q '^generated-by: gatesyn' $(LINT_LOG)/$(1).log || { echo "$(1): no output from gatesyn"; exit 1; }; \
	left=$$(grep -v -E -e '^generated-by: ' -e '^Note: ' $(LINT_LOG)/$(1).log \
	    | grep -v -E -f <(grep -v -e '^#' -e '^$$' tools/elab_waivers.txt | sed 's/ # .*//')); \
	test -z "$$left" || echo "$$left"; \
	test "$$rc" = 0 -a -z "$$left" || { echo "$(1): elaboration check failed (exit $$rc), log in $(LINT_LOG)/$(1).log"; exit 1; }
endef

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: $* build"
	@mkdir -p $(LINT_LOG)
	@$(GATESYN) lint --top $(DESIGN_TOP) $(ELAB_RULES) $(addprefix -G ,$(BUILD_$*)) \
	    -D $(MACRO_DEFINE) $(addprefix --ours ,$(shell cat $(MACRO_FILES))) \
	    -f $(DESIGN_FILES) > $(LINT_LOG)/elab-$*.log 2>&1; echo $$? > $(LINT_LOG)/elab-$*.rc
	$(call elab_check,elab-$*)

elab-library-%:
	@echo "elab: $*"
	@mkdir -p $(LINT_LOG)
	@$(GATESYN) lint --top $* $(ELAB_RULES) $(addprefix -G ,$(LIBRARY_PARAMS_$*)) \
	    -D $(MACRO_DEFINE) $(addprefix --ours ,$(shell cat $(MACRO_FILES))) \
	    -f $(LIBRARY_FILES) > $(LINT_LOG)/elab-library-$*.log 2>&1; \
	    echo $$? > $(LINT_LOG)/elab-library-$*.rc
	$(call elab_check,elab-library-$*)
	@$(GATESYN) lint --top $* $(ELAB_RULES) $(addprefix -G ,$(LIBRARY_PARAMS_$*)) \
	    -f $(LIBRARY_FILES) > $(LINT_LOG)/elab-library-$*-flops.log 2>&1; \
	    echo $$? > $(LINT_LOG)/elab-library-$*-flops.rc
	$(call elab_check,elab-library-$*-flops)
