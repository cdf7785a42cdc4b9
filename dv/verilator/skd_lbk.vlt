`verilator_config

// PORTS
public_flat_rw -module "skd_lbk" -var "clk"
public_flat_rw -module "skd_lbk" -var "rst"
public_flat_rw -module "skd_lbk" -var "s_fine_valid"
public_flat_rw -module "skd_lbk" -var "s_fine_channel"
public_flat_rw -module "skd_lbk" -var "s_fine_code"
public_flat_rw -module "skd_lbk" -var "s_fine_cal"
public_flat_rw -module "skd_lbk" -var "s_fine_coarse"
public_flat_rw -module "skd_lbk" -var "s_fine_time"
public_flat_rw -module "skd_lbk" -var "s_fine_fine"
public_flat_rw -module "skd_lbk" -var "s_fine_uncal"
public_flat_rd -module "skd_lbk" -var "m_corr_valid"
public_flat_rd -module "skd_lbk" -var "m_corr_channel"
public_flat_rd -module "skd_lbk" -var "m_corr_code"
public_flat_rd -module "skd_lbk" -var "m_corr_cal"
public_flat_rd -module "skd_lbk" -var "m_corr_coarse"
public_flat_rd -module "skd_lbk" -var "m_corr_time"
public_flat_rd -module "skd_lbk" -var "m_corr_fine"
public_flat_rd -module "skd_lbk" -var "m_corr_latency"
public_flat_rd -module "skd_lbk" -var "m_corr_uncal"
public_flat_rd -module "skd_lbk" -var "m_corr_gate"
public_flat_rd -module "skd_lbk" -var "m_corr_lat_range"
public_flat_rd -module "skd_lbk" -var "lat_max"
public_flat_rd -module "skd_lbk" -var "gate_active"
public_flat_rd -module "skd_lbk" -var "gate_end_time"
public_flat_rw -module "skd_lbk" -var "s_decision_valid"
public_flat_rw -module "skd_lbk" -var "s_decision_kind"
public_flat_rw -module "skd_lbk" -var "s_decision_channel"
public_flat_rw -module "skd_lbk" -var "s_decision_coarse"
public_flat_rw -module "skd_lbk" -var "s_decision_fine"
public_flat_rw -module "skd_lbk" -var "s_decision_time"
public_flat_rw -module "skd_lbk" -var "s_bedge_valid"
public_flat_rw -module "skd_lbk" -var "s_bedge_coarse"
public_flat_rw -module "skd_lbk" -var "s_bedge_fine"
public_flat_rw -module "skd_lbk" -var "s_bedge_latency"
public_flat_rw -module "skd_lbk" -var "coarse_count"
public_flat_rw -module "skd_lbk" -var "tod_time"
public_flat_rw -module "skd_lbk" -var "epoch_tick"
public_flat_rw -module "skd_lbk" -var "interval_us"
public_flat_rw -module "skd_lbk" -var "cal_active"
public_flat_rd -module "skd_lbk" -var "lbk_pulse"
public_flat_rd -module "skd_lbk" -var "lbk_fine"
public_flat_rd -module "skd_lbk" -var "lbk_sel"
public_flat_rd -module "skd_lbk" -var "lbk_fault"
public_flat_rw -module "skd_lbk" -var "s_reg_req"
public_flat_rw -module "skd_lbk" -var "s_reg_write"
public_flat_rw -module "skd_lbk" -var "s_reg_addr"
public_flat_rw -module "skd_lbk" -var "s_reg_wdata"
public_flat_rd -module "skd_lbk" -var "s_reg_ack"
public_flat_rd -module "skd_lbk" -var "s_reg_rdata"
public_flat_rd -module "skd_lbk" -var "s_reg_err"
