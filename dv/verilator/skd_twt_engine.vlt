`verilator_config

// PORTS
public_flat_rw -module "skd_twt_engine" -var "clk"
public_flat_rw -module "skd_twt_engine" -var "rst"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_valid"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_tag"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_t1"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_t2"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_t3"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_t4"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_generation"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_station_generation"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_ratio"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_a0"
public_flat_rw -module "skd_twt_engine" -var "s_exchange_calibrated"
public_flat_rd -module "skd_twt_engine" -var "s_exchange_ready"
public_flat_rw -module "skd_twt_engine" -var "s_sample_valid"
public_flat_rd -module "skd_twt_engine" -var "s_sample_ready"
public_flat_rw -module "skd_twt_engine" -var "s_sample_exchange"
public_flat_rw -module "skd_twt_engine" -var "s_sample_station"
public_flat_rw -module "skd_twt_engine" -var "s_sample_ours"
public_flat_rw -module "skd_twt_engine" -var "s_sample_bias"
public_flat_rd -module "skd_twt_engine" -var "m_check_rtt"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_valid"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_port"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_tag"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_generation"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_station_generation"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_theta"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_d_ms"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_rtt"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_asymmetry"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_x"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_saturated"
public_flat_rd -module "skd_twt_engine" -var "m_exchange_calibrated"
public_flat_rd -module "skd_twt_engine" -var "m_sample_valid"
public_flat_rd -module "skd_twt_engine" -var "m_sample_port"
public_flat_rd -module "skd_twt_engine" -var "m_sample_value"
public_flat_rd -module "skd_twt_engine" -var "m_sample_out_of_range"
