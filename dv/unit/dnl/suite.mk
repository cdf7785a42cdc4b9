TOPLEVEL := skd_dnl
SOURCES  := rtl/common/skd_fifo.v rtl/common/skd_ram_1rw.v rtl/dnl/skd_dnl_fine.v \
            rtl/dnl/skd_dnl_table.v rtl/dnl/skd_dnl_hist.v rtl/dnl/skd_dnl_build.v \
            rtl/dnl/skd_dnl_ctrl.v rtl/dnl/skd_dnl.v
PARAMS   := N_IN=4
