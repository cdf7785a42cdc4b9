[tasks]
fraction
scale_same
scale_carry
exact_halves
exact_sum

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
fraction: read_slang -D FRACTION skd_dnl_scale_formal.sv --top skd_dnl_scale_formal
scale_same: read_slang -D SAME_HIGH skd_dnl_scale_formal.sv --top skd_dnl_scale_formal
scale_carry: read_slang skd_dnl_scale_formal.sv --top skd_dnl_scale_formal
exact_halves: read_slang -D EXACT_HALVES skd_dnl_scale_formal.sv --top skd_dnl_scale_formal
exact_sum: read_slang -D EXACT_SUM skd_dnl_scale_formal.sv --top skd_dnl_scale_formal
prep -top skd_dnl_scale_formal

[files]
skd_dnl_scale_formal.sv
