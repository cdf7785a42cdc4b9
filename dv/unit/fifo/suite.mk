TOPLEVEL := skd_fifo
SOURCES  := rtl/common/skd_fifo.v
CHECKERS := dv/checkers/skd_fifo_checker.sv dv/checkers/skd_common_bind.sv
VARIANTS := deep shallow group three

ifeq ($(VARIANT),deep)
PARAMS := WIDTH=16 DEPTH=16
endif
ifeq ($(VARIANT),shallow)
PARAMS := WIDTH=8 DEPTH=2
endif
ifeq ($(VARIANT),group)
PARAMS := WIDTH=50 DEPTH=72
endif
ifeq ($(VARIANT),three)
PARAMS := WIDTH=8 DEPTH=3
endif
