+incdir+rtl/include
rtl/common/skd_fifo.v
rtl/common/skd_ram_1rw.v
rtl/common/skd_ram_1r1w.v
rtl/common/skd_event_counter.v
