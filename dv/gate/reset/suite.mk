# The synthesized large build, from X, through reset.
TOPLEVEL     := skd_gnssdo
SOURCES       = $(GATE_NETLIST) $(GATE_CELLS)
FILELISTS    := rtl/macros/skd_macros.f
RANDOM_START :=
TIMEOUT      := 3600
