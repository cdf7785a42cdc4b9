TOPLEVEL := skd_twt_port
# The front end's sources, for the integrator's file list.
SOURCES  := rtl/tsc/skd_tsc_key.v rtl/twt/skd_twt_crc.v rtl/twt/skd_twt_tadd.v \
            rtl/twt/skd_twt_tcmp.v rtl/twt/skd_twt_tx.v rtl/twt/skd_twt_rx.v \
            rtl/twt/skd_twt_bound.v rtl/twt/skd_twt_markq.v rtl/twt/skd_twt_pair.v \
            rtl/twt/skd_twt_port.v
CHECKERS := dv/checkers/skd_twt_port_checker.sv dv/checkers/skd_twt_port_bind.sv
