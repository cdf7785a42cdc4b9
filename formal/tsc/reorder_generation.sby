[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top skd_tsc_reorder_generation_formal skd_tsc_reorder.v skd_tsc_reorder_env_formal.sv skd_tsc_reorder_generation_formal.sv
cover: read_slang -DCOVER --top skd_tsc_reorder_generation_formal skd_tsc_reorder.v skd_tsc_reorder_env_formal.sv skd_tsc_reorder_generation_formal.sv
prep -top skd_tsc_reorder_generation_formal
setundef -anyseq

[files]
../../rtl/tsc/skd_tsc_reorder.v
skd_tsc_reorder_env_formal.sv
skd_tsc_reorder_generation_formal.sv
