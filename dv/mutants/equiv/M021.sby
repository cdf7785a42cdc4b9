[options]
mode prove
vcd off

[engines]
abc scorr; pdr

[script]
read_slang -Irtl/include -yrtl/tod -yrtl/common --libext .v --top skd_tod_step --top skd_tod_step_original rtl/tod/skd_tod_step.v skd_tod_step_original.v
proc
opt_clean
# Every register but the mutated one is compared as an output as well,
# which leaves the solver only the mutated register to reason about.
expose -dff skd_tod_step_original/w:* skd_tod_step_original/w:host_q_reg %d
expose -dff skd_tod_step/w:* skd_tod_step/w:host_q_reg %d
miter -equiv -flatten -make_outputs skd_tod_step_original skd_tod_step skd_miter
read_slang --extern-modules --top skd_equiv_harness skd_equiv_harness.sv
prep -top skd_equiv_harness
setundef -anyseq
# Both copies start from the same state, all zeros. Every register of the
# unit has a synchronous reset, so the start state plays no part after the
# first cycle, and the common start lets signal correspondence pair the
# registers of the two copies before PDR.
setundef -zero -init

[files]
../../../rtl
../../../build/equiv/skd_tod_step_original.v
skd_equiv_harness.sv
