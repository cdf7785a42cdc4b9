# Shared build of the top-level suites: the whole design with every bound
# checker, in both builds unless a suite narrows VARIANTS.
TOPLEVEL      := skd_gnssdo
FILELISTS     := rtl/skd_gnssdo.f
CHECKERS      := $(sort $(filter-out %_bind.sv,$(wildcard dv/checkers/*.sv))) \
                 $(sort $(wildcard dv/checkers/*_bind.sv))
INCDIRS       := rtl/include rtl/alu
VARIANTS      := small large
SPLIT         := each
RANDOM_START   = $(sort $(basename $(notdir $(filter %.v,$(shell cat rtl/skd_gnssdo.f rtl/common/skd_common.f)))))
TIMEOUT       := 900

ifeq ($(VARIANT),small)
PARAMS := N_IN=4 N_OUT=2 N_TAU=11 N_FIB=2
endif
ifeq ($(VARIANT),large)
PARAMS := N_IN=16 N_OUT=8 N_TAU=17 N_FIB=4
endif
