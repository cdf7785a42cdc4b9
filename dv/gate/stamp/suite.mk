# Records from every channel through the stream at rated load, on the
# synthesized large build from X.
TOPLEVEL     := skd_gnssdo
SOURCES       = $(GATE_NETLIST) $(GATE_CELLS)
FILELISTS    := rtl/macros/skd_macros.f
TEST_DIR     := dv/top/stamp
TEST_MODULE  := test_stamp
TESTCASE     ?= test_rated_load_all_channels
RANDOM_START :=
TIMEOUT      := 7200
