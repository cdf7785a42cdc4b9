[tasks]
prove
reach

[options]
prove: mode bmc
reach: mode cover
depth 26

[engines]
smtbmc bitwuzla

[script]
read_slang --top skd_tod_inc_formal skd_tod_div12.v skd_tod_inc.v skd_tod_inc_formal.sv
prep -top skd_tod_inc_formal
cutpoint skd_tod_inc_formal/w:u_inc.u_div_*.work_reg skd_tod_inc_formal/w:u_inc.u_div_*.rem_reg

[files]
../../rtl/tod/skd_tod_div12.v
../../rtl/tod/skd_tod_inc.v
skd_tod_inc_formal.sv
