`verilator_config

// PORTS
public_flat_rw -module "skd_twt_port" -var "clk"
public_flat_rw -module "skd_twt_port" -var "rst"
public_flat_rw -module "skd_twt_port" -var "enable"
public_flat_rw -module "skd_twt_port" -var "win_before"
public_flat_rw -module "skd_twt_port" -var "win_after"
public_flat_rw -module "skd_twt_port" -var "tx_delay"
public_flat_rw -module "skd_twt_port" -var "mark_valid"
public_flat_rw -module "skd_twt_port" -var "mark_tag"
public_flat_rw -module "skd_twt_port" -var "mark_generation"
public_flat_rw -module "skd_twt_port" -var "mark_slewing"
public_flat_rw -module "skd_twt_port" -var "mark_time"
public_flat_rw -module "skd_twt_port" -var "tod_time"
public_flat_rw -module "skd_twt_port" -var "tod_generation"
public_flat_rw -module "skd_twt_port" -var "tod_slewing"
public_flat_rw -module "skd_twt_port" -var "epoch_tick"
public_flat_rw -module "skd_twt_port" -var "step_generation"
public_flat_rw -module "skd_twt_port" -var "delivery_bound"
public_flat_rw -module "skd_twt_port" -var "s_mark_valid"
public_flat_rw -module "skd_twt_port" -var "s_mark_time"
public_flat_rw -module "skd_twt_port" -var "s_mark_generation"
public_flat_rw -module "skd_twt_port" -var "m_tx_ready"
public_flat_rw -module "skd_twt_port" -var "s_rx_valid"
public_flat_rw -module "skd_twt_port" -var "s_rx_data"
public_flat_rw -module "skd_twt_port" -var "s_rx_first"
public_flat_rw -module "skd_twt_port" -var "s_rx_last"
public_flat_rw -module "skd_twt_port" -var "s_rx_error"
public_flat_rw -module "skd_twt_port" -var "status"
public_flat_rw -module "skd_twt_port" -var "result_tag"
public_flat_rw -module "skd_twt_port" -var "result_flags"
public_flat_rw -module "skd_twt_port" -var "result_theta"
public_flat_rw -module "skd_twt_port" -var "result_d_ms"
public_flat_rd -module "skd_twt_port" -var "m_tx_valid"
public_flat_rd -module "skd_twt_port" -var "m_tx_data"
public_flat_rd -module "skd_twt_port" -var "m_tx_last"
public_flat_rd -module "skd_twt_port" -var "m_decision_valid"
public_flat_rd -module "skd_twt_port" -var "m_decision_exchange"
public_flat_rd -module "skd_twt_port" -var "m_decision_tag"
public_flat_rd -module "skd_twt_port" -var "m_decision_t1"
public_flat_rd -module "skd_twt_port" -var "m_decision_t2"
public_flat_rd -module "skd_twt_port" -var "m_decision_t3"
public_flat_rd -module "skd_twt_port" -var "m_decision_t4"
public_flat_rd -module "skd_twt_port" -var "m_decision_generation"
public_flat_rd -module "skd_twt_port" -var "m_decision_station_generation"
public_flat_rd -module "skd_twt_port" -var "m_decision_station_status"
public_flat_rd -module "skd_twt_port" -var "m_decision_reading_tag"
public_flat_rd -module "skd_twt_port" -var "m_decision_reading_flags"
public_flat_rd -module "skd_twt_port" -var "m_decision_reading_generation"
public_flat_rd -module "skd_twt_port" -var "m_decision_reading_value"
public_flat_rd -module "skd_twt_port" -var "event_tx_frame"
public_flat_rd -module "skd_twt_port" -var "event_tx_skip"
public_flat_rd -module "skd_twt_port" -var "event_rx_frame"
public_flat_rd -module "skd_twt_port" -var "event_rx_crc"
public_flat_rd -module "skd_twt_port" -var "event_rx_length"
public_flat_rd -module "skd_twt_port" -var "event_rx_type"
public_flat_rd -module "skd_twt_port" -var "event_rx_phy"
public_flat_rd -module "skd_twt_port" -var "event_rx_restart"
public_flat_rd -module "skd_twt_port" -var "event_queue_full"
public_flat_rd -module "skd_twt_port" -var "event_stale"
public_flat_rd -module "skd_twt_port" -var "event_duplicate"
public_flat_rd -module "skd_twt_port" -var "event_no_mark"
public_flat_rd -module "skd_twt_port" -var "event_multi_mark"
public_flat_rd -module "skd_twt_port" -var "event_stepped"
public_flat_rd -module "skd_twt_port" -var "event_mark_unpaired"
public_flat_rd -module "skd_twt_port" -var "last_mark_tag"
