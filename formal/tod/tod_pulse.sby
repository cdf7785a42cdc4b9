[options]
mode bmc
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top skd_tod_pulse_formal skd_event_counter.v skd_tod_pulse.v skd_tod_pulse_formal.sv
prep -top skd_tod_pulse_formal
cutpoint skd_tod_pulse_formal/w:u_pulse.target_sec_reg skd_tod_pulse_formal/w:u_pulse.target_ns_reg skd_tod_pulse_formal/w:u_pulse.target_frac_reg skd_tod_pulse_formal/w:u_pulse.lead_s12_reg

[files]
../../rtl/common/skd_event_counter.v
../../rtl/tod/skd_tod_pulse.v
skd_tod_pulse_formal.sv
