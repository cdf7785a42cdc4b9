`verilator_config

// PORTS
public_flat_rw -module "skd_twt_cal" -var "clk"
public_flat_rw -module "skd_twt_cal" -var "rst"
public_flat_rw -module "skd_twt_cal" -var "enable"
public_flat_rw -module "skd_twt_cal" -var "cal_enable"
public_flat_rw -module "skd_twt_cal" -var "k_setting"
public_flat_rw -module "skd_twt_cal" -var "cal_gate"
public_flat_rw -module "skd_twt_cal" -var "gnss_bias"
public_flat_rw -module "skd_twt_cal" -var "a0_load"
public_flat_rw -module "skd_twt_cal" -var "a0_load_value"
public_flat_rw -module "skd_twt_cal" -var "s_exchange_valid"
public_flat_rw -module "skd_twt_cal" -var "s_exchange_tag"
public_flat_rw -module "skd_twt_cal" -var "s_exchange_x"
public_flat_rw -module "skd_twt_cal" -var "s_exchange_generation"
public_flat_rw -module "skd_twt_cal" -var "s_exchange_station_generation"
public_flat_rw -module "skd_twt_cal" -var "s_station_valid"
public_flat_rw -module "skd_twt_cal" -var "s_station_tag"
public_flat_rw -module "skd_twt_cal" -var "s_station_value"
public_flat_rw -module "skd_twt_cal" -var "s_station_generation"
public_flat_rw -module "skd_twt_cal" -var "s_station_usable"
public_flat_rw -module "skd_twt_cal" -var "s_reading_valid"
public_flat_rw -module "skd_twt_cal" -var "s_reading_tag"
public_flat_rw -module "skd_twt_cal" -var "s_reading_value"
public_flat_rw -module "skd_twt_cal" -var "s_reading_generation"
public_flat_rw -module "skd_twt_cal" -var "s_reading_usable"
public_flat_rd -module "skd_twt_cal" -var "m_sample_valid"
public_flat_rw -module "skd_twt_cal" -var "m_sample_ready"
public_flat_rd -module "skd_twt_cal" -var "m_sample_exchange"
public_flat_rd -module "skd_twt_cal" -var "m_sample_station"
public_flat_rd -module "skd_twt_cal" -var "m_sample_ours"
public_flat_rd -module "skd_twt_cal" -var "m_sample_bias"
public_flat_rw -module "skd_twt_cal" -var "s_sample_valid"
public_flat_rw -module "skd_twt_cal" -var "s_sample_value"
public_flat_rw -module "skd_twt_cal" -var "s_sample_out_of_range"
public_flat_rd -module "skd_twt_cal" -var "a0"
public_flat_rd -module "skd_twt_cal" -var "calibrated"
public_flat_rd -module "skd_twt_cal" -var "sum_phase"
public_flat_rd -module "skd_twt_cal" -var "sum_count"
public_flat_rd -module "skd_twt_cal" -var "part_overflow"
public_flat_rd -module "skd_twt_cal" -var "sample_event"
public_flat_rd -module "skd_twt_cal" -var "reject_event"
public_flat_rd -module "skd_twt_cal" -var "done_event"
public_flat_rd -module "skd_twt_cal" -var "restart_event"
