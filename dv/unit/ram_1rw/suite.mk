TOPLEVEL  := skd_ram_1rw
SOURCES   := rtl/common/skd_ram_1rw.v
FILELISTS := rtl/macros/skd_macros.f
CHECKERS  := dv/checkers/skd_ram_1rw_checker.sv dv/checkers/skd_common_bind.sv
VARIANTS  := flops flops_large flops_at_limit macros_histogram macros_allan macros_table_small

ifeq ($(VARIANT),flops)
PARAMS := DEPTH=100 WIDTH=12 ADDR_W=7
endif
ifeq ($(VARIANT),flops_large)
PARAMS := DEPTH=4608 WIDTH=21 ADDR_W=13
endif
ifeq ($(VARIANT),flops_at_limit)
PARAMS  := DEPTH=128 WIDTH=32 ADDR_W=7
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_histogram)
PARAMS  := DEPTH=4608 WIDTH=21 ADDR_W=13
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_allan)
PARAMS  := DEPTH=816 WIDTH=64 ADDR_W=10
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_table_small)
PARAMS  := DEPTH=1536 WIDTH=18 ADDR_W=11
DEFINES := SKD_RAM_MACROS
endif
