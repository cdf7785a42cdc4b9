TOPLEVEL := skd_twt_port
# The front end's sources, for the integrator's file list.
SOURCES  := rtl/tsc/skd_tsc_key.v rtl/twt/skd_twt_crc.v rtl/twt/skd_twt_time_add.v \
            rtl/twt/skd_twt_time_compare.v rtl/twt/skd_twt_tx.v rtl/twt/skd_twt_rx.v \
            rtl/twt/skd_twt_bound.v rtl/twt/skd_twt_mark_queue.v rtl/twt/skd_twt_pair.v \
            rtl/twt/skd_twt_port.v
CHECKERS := dv/checkers/skd_twt_port_checker.sv dv/checkers/skd_twt_port_bind.sv

# The four longest cases run on their own; each draws its stimulus from a
# random generator of its own.
SPLIT    := decision_waits_for_bound duplicate_and_stale_at_rated_load random_traffic_seed_1 \
            random_traffic_seed_2
