`verilator_config

// PORTS
public_flat_rw -module "skd_twt_link" -var "clk"
public_flat_rw -module "skd_twt_link" -var "rst"
public_flat_rw -module "skd_twt_link" -var "enable"
public_flat_rw -module "skd_twt_link" -var "epoch_tick"
public_flat_rw -module "skd_twt_link" -var "rtt_gate"
public_flat_rw -module "skd_twt_link" -var "link_timeout"
public_flat_rw -module "skd_twt_link" -var "s_check_rtt"
public_flat_rw -module "skd_twt_link" -var "s_result_valid"
public_flat_rw -module "skd_twt_link" -var "s_result_tag"
public_flat_rw -module "skd_twt_link" -var "s_result_generation"
public_flat_rw -module "skd_twt_link" -var "s_result_station_generation"
public_flat_rw -module "skd_twt_link" -var "s_result_theta"
public_flat_rw -module "skd_twt_link" -var "s_result_d_ms"
public_flat_rw -module "skd_twt_link" -var "s_result_rtt"
public_flat_rw -module "skd_twt_link" -var "s_result_asymmetry"
public_flat_rw -module "skd_twt_link" -var "s_result_x"
public_flat_rw -module "skd_twt_link" -var "s_result_saturated"
public_flat_rw -module "skd_twt_link" -var "s_result_calibrated"
public_flat_rd -module "skd_twt_link" -var "link_up"
public_flat_rd -module "skd_twt_link" -var "result_tag"
public_flat_rd -module "skd_twt_link" -var "result_flags"
public_flat_rd -module "skd_twt_link" -var "result_theta"
public_flat_rd -module "skd_twt_link" -var "result_d_ms"
public_flat_rd -module "skd_twt_link" -var "result_rtt"
public_flat_rd -module "skd_twt_link" -var "result_asymmetry"
public_flat_rd -module "skd_twt_link" -var "m_part_valid"
public_flat_rd -module "skd_twt_link" -var "m_part_tag"
public_flat_rd -module "skd_twt_link" -var "m_part_x"
public_flat_rd -module "skd_twt_link" -var "m_part_generation"
public_flat_rd -module "skd_twt_link" -var "m_part_station_generation"
public_flat_rd -module "skd_twt_link" -var "accepted_event"
public_flat_rd -module "skd_twt_link" -var "outlier_event"
public_flat_rd -module "skd_twt_link" -var "up_event"
public_flat_rd -module "skd_twt_link" -var "down_event"
