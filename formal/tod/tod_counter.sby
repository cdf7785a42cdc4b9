[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top skd_tod_counter_formal skd_tod_offset.v skd_tod_counter.v skd_tod_counter_formal.sv
prep -top skd_tod_counter_formal

[files]
../../rtl/include/skd_select_add.vh
../../rtl/tod/skd_tod_offset.v
../../rtl/tod/skd_tod_counter.v
skd_tod_counter_formal.sv
