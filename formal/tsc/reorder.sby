[tasks]
safety
progress

[options]
mode prove
safety: depth 5
progress: depth 10

[engines]
smtbmc bitwuzla

[script]
safety: read_slang --top skd_tsc_reorder_formal skd_tsc_reorder.v skd_tsc_reorder_env_formal.sv skd_tsc_reorder_formal.sv
progress: read_slang -DPROGRESS --top skd_tsc_reorder_formal skd_tsc_reorder.v skd_tsc_reorder_env_formal.sv skd_tsc_reorder_formal.sv
prep -top skd_tsc_reorder_formal
setundef -anyseq

[files]
../../rtl/tsc/skd_tsc_reorder.v
skd_tsc_reorder_env_formal.sv
skd_tsc_reorder_formal.sv
