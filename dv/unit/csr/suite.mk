TOPLEVEL := skd_csr
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_ram_1r1w.v rtl/csr/skd_csr_axil.v \
            rtl/csr/skd_csr_stream.v rtl/csr/skd_csr.v
CHECKERS := dv/checkers/skd_csr_checker.sv dv/checkers/skd_csr_bind.sv
PARAMS   := N_IN=4 N_OUT=2 N_TAU=11 N_FIB=2

# Shared event counters and their checker
SOURCES  += rtl/common/skd_event_counter.v
CHECKERS += dv/checkers/skd_event_counter_checker.sv dv/checkers/skd_common_counter_bind.sv
