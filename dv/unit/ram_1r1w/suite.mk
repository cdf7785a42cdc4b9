TOPLEVEL  := skd_ram_1r1w
SOURCES   := rtl/common/skd_ram_1r1w.v
FILELISTS := rtl/macros/skd_macros.f
CHECKERS  := dv/checkers/skd_ram_1r1w_checker.sv dv/checkers/skd_common_bind.sv
VARIANTS  := flops flops_history flops_results_small macros_history macros_stream macros_deep \
             macros_payload macros_payload_small macros_results

# Sizes of the design's instances, large and small builds: skd_tod history
# 128x94, skd_tsc payload 131x186 and 75x186, skd_avar results 68x64 and
# 44x64, skd_csr stream 64x128.
ifeq ($(VARIANT),flops)
PARAMS := DEPTH=24 WIDTH=10 ADDR_W=5
endif
ifeq ($(VARIANT),flops_history)
PARAMS := DEPTH=128 WIDTH=94 ADDR_W=7
endif
ifeq ($(VARIANT),flops_results_small)
PARAMS  := DEPTH=44 WIDTH=64 ADDR_W=6
DEFINES := SKD_RAM_MACROS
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
ifeq ($(VARIANT),macros_payload)
PARAMS  := DEPTH=131 WIDTH=186 ADDR_W=8
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_payload_small)
PARAMS  := DEPTH=75 WIDTH=186 ADDR_W=7
DEFINES := SKD_RAM_MACROS
endif
ifeq ($(VARIANT),macros_results)
PARAMS  := DEPTH=68 WIDTH=64 ADDR_W=7
DEFINES := SKD_RAM_MACROS
endif
