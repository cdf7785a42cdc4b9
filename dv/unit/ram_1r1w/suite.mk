TOPLEVEL  := skd_ram_1r1w
SOURCES   := rtl/common/skd_ram_1r1w.v
FILELISTS := rtl/macros/skd_macros.f
CHECKERS  := dv/checkers/skd_ram_1r1w_checker.sv dv/checkers/skd_common_bind.sv
VARIANTS  := flops flops_history macros_history macros_stream macros_deep

ifeq ($(VARIANT),flops)
PARAMS := DEPTH=24 WIDTH=10 ADDR_W=5
endif
ifeq ($(VARIANT),flops_history)
PARAMS := DEPTH=128 WIDTH=94 ADDR_W=7
endif
ifeq ($(VARIANT),macros_history)
PARAMS  := DEPTH=128 WIDTH=94 ADDR_W=7
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_stream)
PARAMS  := DEPTH=64 WIDTH=128 ADDR_W=6
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_deep)
PARAMS  := DEPTH=300 WIDTH=40 ADDR_W=9
DEFINES := SKD_RAM_MACROS
endif
