[options]
# Bounded. The AIG of two copies of the sequencer for PDR did not fit in
# 16 GB, and past depth 12 each step of this check takes minutes on a loaded
# machine. Depth 12 covers a program start two cycles after reset and
# its first instructions, past the point where the fetch address of the two
# copies is the same again.
mode bmc
depth 12
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -Irtl/include -Irtl/alu -yrtl/alu -yrtl/common --libext .v --top skd_alu --top skd_alu_original rtl/alu/skd_alu.v skd_alu_original.v
proc
opt_clean
miter -equiv -flatten -make_outputs skd_alu_original skd_alu skd_miter
read_slang --extern-modules --top skd_equiv_harness skd_equiv_harness.sv
prep -top skd_equiv_harness
setundef -anyseq
# Both copies start from the same state, all zeros. The datapath registers
# are not reset, and with start states of their own the two copies would
# differ in the load/store address of the first cycle after reset.
setundef -zero -init

[files]
../../../rtl
../../../build/equiv/skd_alu_original.v
skd_equiv_harness.sv
