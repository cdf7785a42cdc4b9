`verilator_config

// PORTS
public_flat_rw -module "skd_tsc" -var "clk"
public_flat_rw -module "skd_tsc" -var "rst"
public_flat_rw -module "skd_tsc" -var "tdc_valid"
public_flat_rw -module "skd_tsc" -var "tdc_code"
public_flat_rw -module "skd_tsc" -var "coarse_count"
public_flat_rw -module "skd_tsc" -var "tod_time"
public_flat_rw -module "skd_tsc" -var "epoch_tick"
public_flat_rw -module "skd_tsc" -var "grid_time"
public_flat_rw -module "skd_tsc" -var "cal_active"
public_flat_rw -module "skd_tsc" -var "time_step"
public_flat_rd -module "skd_tsc" -var "hist_rd_en"
public_flat_rd -module "skd_tsc" -var "hist_rd_addr"
public_flat_rw -module "skd_tsc" -var "hist_rd_data"
public_flat_rd -module "skd_tsc" -var "m_stamp_valid"
public_flat_rd -module "skd_tsc" -var "m_stamp_channel"
public_flat_rd -module "skd_tsc" -var "m_stamp_code"
public_flat_rd -module "skd_tsc" -var "m_stamp_cal"
public_flat_rd -module "skd_tsc" -var "m_stamp_coarse"
public_flat_rd -module "skd_tsc" -var "m_stamp_time"
public_flat_rw -module "skd_tsc" -var "s_corr_valid"
public_flat_rw -module "skd_tsc" -var "s_corr_channel"
public_flat_rw -module "skd_tsc" -var "s_corr_code"
public_flat_rw -module "skd_tsc" -var "s_corr_cal"
public_flat_rw -module "skd_tsc" -var "s_corr_coarse"
public_flat_rw -module "skd_tsc" -var "s_corr_time"
public_flat_rw -module "skd_tsc" -var "s_corr_fine"
public_flat_rw -module "skd_tsc" -var "s_corr_latency"
public_flat_rw -module "skd_tsc" -var "s_corr_uncal"
public_flat_rw -module "skd_tsc" -var "s_corr_gate"
public_flat_rw -module "skd_tsc" -var "s_corr_lat_range"
public_flat_rw -module "skd_tsc" -var "lat_max"
public_flat_rw -module "skd_tsc" -var "gate_active"
public_flat_rw -module "skd_tsc" -var "gate_end_time"
public_flat_rd -module "skd_tsc" -var "m_decision_valid"
public_flat_rd -module "skd_tsc" -var "m_decision_kind"
public_flat_rd -module "skd_tsc" -var "m_decision_channel"
public_flat_rd -module "skd_tsc" -var "m_decision_coarse"
public_flat_rd -module "skd_tsc" -var "m_decision_fine"
public_flat_rd -module "skd_tsc" -var "m_decision_time"
public_flat_rd -module "skd_tsc" -var "m_hit_valid"
public_flat_rd -module "skd_tsc" -var "m_hit_channel"
public_flat_rd -module "skd_tsc" -var "m_hit_code"
public_flat_rd -module "skd_tsc" -var "m_bedge_valid"
public_flat_rd -module "skd_tsc" -var "m_bedge_coarse"
public_flat_rd -module "skd_tsc" -var "m_bedge_fine"
public_flat_rd -module "skd_tsc" -var "m_bedge_latency"
public_flat_rd -module "skd_tsc" -var "m_bedge_time"
public_flat_rd -module "skd_tsc" -var "m_gnss_valid"
public_flat_rd -module "skd_tsc" -var "m_gnss_coarse"
public_flat_rd -module "skd_tsc" -var "m_gnss_fine"
public_flat_rd -module "skd_tsc" -var "m_gnss_latency"
public_flat_rd -module "skd_tsc" -var "m_gnss_time"
public_flat_rd -module "skd_tsc" -var "m_rec_valid"
public_flat_rd -module "skd_tsc" -var "m_rec_time"
public_flat_rd -module "skd_tsc" -var "m_rec_channel"
public_flat_rd -module "skd_tsc" -var "m_rec_flags"
public_flat_rd -module "skd_tsc" -var "m_fib_valid"
public_flat_rd -module "skd_tsc" -var "m_fib_port"
public_flat_rd -module "skd_tsc" -var "m_fib_time"
public_flat_rd -module "skd_tsc" -var "m_fib_generation"
public_flat_rd -module "skd_tsc" -var "delivery_bound"
public_flat_rd -module "skd_tsc" -var "step_generation"
public_flat_rd -module "skd_tsc" -var "capture_drop"
public_flat_rd -module "skd_tsc" -var "watermark"
public_flat_rw -module "skd_tsc" -var "s_reg_req"
public_flat_rw -module "skd_tsc" -var "s_reg_write"
public_flat_rw -module "skd_tsc" -var "s_reg_addr"
public_flat_rw -module "skd_tsc" -var "s_reg_wdata"
public_flat_rd -module "skd_tsc" -var "s_reg_ack"
public_flat_rd -module "skd_tsc" -var "s_reg_rdata"
public_flat_rd -module "skd_tsc" -var "s_reg_err"

// REORDER BUFFER
public_flat_rd -module "skd_tsc_buffer" -var "s_valid"
public_flat_rd -module "skd_tsc_reorder" -var "in_valid_reg"
public_flat_rd -module "skd_tsc_reorder" -var "level_reg"
public_flat_rd -module "skd_tsc_reorder" -var "natural_pop"
public_flat_rd -module "skd_tsc_reorder" -var "forced_pop"
public_flat_rd -module "skd_tsc_reorder" -var "head_gate"
public_flat_rd -module "skd_tsc_reorder" -var "head_key"
public_flat_rd -module "skd_tsc_reorder" -var "valid_reg"
public_flat_rd -module "skd_tsc_reorder" -var "pop"

// GROUP FIFO
public_flat_rd -module "skd_fifo" -var "level_reg"
