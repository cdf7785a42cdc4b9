[tasks]
safety
progress

[options]
mode prove

[engines]
abc pdr

[script]
safety: read_slang --top skd_tsc_reorder_formal skd_tsc_reorder.v skd_tsc_reorder_formal.sv
progress: read_slang -DPROGRESS --top skd_tsc_reorder_formal skd_tsc_reorder.v skd_tsc_reorder_formal.sv
prep -top skd_tsc_reorder_formal
setundef -anyseq

[files]
../../rtl/tsc/skd_tsc_reorder.v
skd_tsc_reorder_formal.sv
