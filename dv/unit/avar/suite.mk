TOPLEVEL := skd_avar
SOURCES  := rtl/common/skd_ram_1rw.v rtl/common/skd_ram_1r1w.v rtl/avar/skd_avar_sched.v \
            rtl/avar/skd_avar_host.v rtl/avar/skd_avar.v
CHECKERS := dv/checkers/skd_avar_checker.sv dv/checkers/skd_avar_bind.sv
VARIANTS := large small

ifeq ($(VARIANT),large)
PARAMS := N_TAU=17
endif
ifeq ($(VARIANT),small)
PARAMS := N_TAU=11
endif
