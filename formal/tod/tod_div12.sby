[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top skd_tod_div12_formal skd_tod_div12.v skd_tod_div12_formal.sv
prep -top skd_tod_div12_formal

[files]
../../rtl/tod/skd_tod_div12.v
skd_tod_div12_formal.sv
