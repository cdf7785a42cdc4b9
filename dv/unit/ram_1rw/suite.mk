TOPLEVEL  := skd_ram_1rw
SOURCES   := rtl/common/skd_ram_1rw.v
FILELISTS := rtl/macros/skd_macros.f
CHECKERS  := dv/checkers/skd_ram_1rw_checker.sv dv/checkers/skd_common_bind.sv
VARIANTS  := flops flops_large flops_at_limit macros_histogram macros_allan macros_table_small \
             macros_table macros_histogram_small macros_allan_small macros_sums macros_sums_small flops_state

# Sizes of the design's instances, large and small builds: skd_dnl table
# 4608x18 and 1536x18, histogram 4608x21 and 1536x21, skd_avar samples
# 816x64 and 528x64, sums 136x64 and 88x64, skd_srv state 64x64.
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
ifeq ($(VARIANT),macros_table)
PARAMS  := DEPTH=4608 WIDTH=18 ADDR_W=13
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_histogram_small)
PARAMS  := DEPTH=1536 WIDTH=21 ADDR_W=11
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_allan_small)
PARAMS  := DEPTH=528 WIDTH=64 ADDR_W=10
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_sums)
PARAMS  := DEPTH=136 WIDTH=64 ADDR_W=8
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_sums_small)
PARAMS  := DEPTH=88 WIDTH=64 ADDR_W=7
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),flops_state)
PARAMS  := DEPTH=64 WIDTH=64 ADDR_W=6
DEFINES := SKD_RAM_MACROS
endif
