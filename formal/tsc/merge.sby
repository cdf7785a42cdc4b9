[tasks]
order
once

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
order: read_slang -I. --top skd_tsc_merge_formal skd_fifo.v skd_tsc_capture.v skd_tsc_merge.v skd_tsc_merge_formal.sv
once: read_slang -I. -DONCE --top skd_tsc_merge_formal skd_fifo.v skd_tsc_capture.v skd_tsc_merge.v skd_tsc_merge_formal.sv
prep -top skd_tsc_merge_formal
setundef -anyseq

[files]
../../rtl/include/skd_defines.vh
../../rtl/common/skd_fifo.v
../../rtl/tsc/skd_tsc_capture.v
../../rtl/tsc/skd_tsc_merge.v
skd_tsc_merge_formal.sv
