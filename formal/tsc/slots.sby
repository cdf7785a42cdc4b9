[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top skd_tsc_slots_formal skd_fifo.v skd_ram_1r1w.v skd_tsc_reorder.v skd_tsc_slots.v skd_tsc_buffer.v skd_tsc_slots_formal.sv
prep -top skd_tsc_slots_formal
setundef -anyseq

[files]
../../rtl/common/skd_fifo.v
../../rtl/common/skd_ram_1r1w.v
../../rtl/include/skd_ram_macros.vh
../../rtl/tsc/skd_tsc_reorder.v
../../rtl/tsc/skd_tsc_slots.v
../../rtl/tsc/skd_tsc_buffer.v
skd_tsc_slots_formal.sv
