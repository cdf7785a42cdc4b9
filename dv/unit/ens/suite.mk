TOPLEVEL := skd_ens
SOURCES  := rtl/ens/skd_ens_check.v rtl/ens/skd_ens_host.v rtl/ens/skd_ens.v
CHECKERS := dv/checkers/skd_ens_checker.sv dv/checkers/skd_ens_bind.sv
VARIANTS := two three inject

export ENS_SUITE_VARIANT := $(VARIANT)

ifeq ($(VARIANT),two)
PARAMS := N_MEMBERS=2
endif
ifeq ($(VARIANT),three)
PARAMS := N_MEMBERS=3
endif
ifeq ($(VARIANT),inject)
PARAMS  := N_MEMBERS=2
DEFINES := SKD_ENS_WEIGHT_INJECT
endif
