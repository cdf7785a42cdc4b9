`verilator_config

// PORTS
public_flat_rw -module "skd_pm" -var "clk"
public_flat_rw -module "skd_pm" -var "rst"
public_flat_rw -module "skd_pm" -var "s_ref_valid"
public_flat_rw -module "skd_pm" -var "s_ref_coarse"
public_flat_rw -module "skd_pm" -var "s_ref_offset"
public_flat_rw -module "skd_pm" -var "s_ref_time"
public_flat_rw -module "skd_pm" -var "s_bedge_valid"
public_flat_rw -module "skd_pm" -var "s_bedge_coarse"
public_flat_rw -module "skd_pm" -var "s_bedge_fine"
public_flat_rw -module "skd_pm" -var "s_bedge_latency"
public_flat_rw -module "skd_pm" -var "coarse_count"
public_flat_rw -module "skd_pm" -var "epoch_tick"
public_flat_rw -module "skd_pm" -var "grid_time"
public_flat_rw -module "skd_pm" -var "interval_us"
public_flat_rw -module "skd_pm" -var "program_start"
public_flat_rw -module "skd_pm" -var "s_reg_req"
public_flat_rw -module "skd_pm" -var "s_reg_write"
public_flat_rw -module "skd_pm" -var "s_reg_addr"
public_flat_rw -module "skd_pm" -var "s_reg_wdata"
public_flat_rd -module "skd_pm" -var "s_reg_ack"
public_flat_rd -module "skd_pm" -var "s_reg_rdata"
public_flat_rd -module "skd_pm" -var "s_reg_err"
public_flat_rw -module "skd_pm" -var "s_ls_rd"
public_flat_rw -module "skd_pm" -var "s_ls_wr"
public_flat_rw -module "skd_pm" -var "s_ls_addr"
public_flat_rw -module "skd_pm" -var "s_ls_wdata"
public_flat_rd -module "skd_pm" -var "s_ls_rdata"
public_flat_rw -module "skd_pm" -var "tick_tag"
public_flat_rw -module "skd_pm" -var "tod_generation"
public_flat_rw -module "skd_pm" -var "gnss_mode"
public_flat_rd -module "skd_pm" -var "m_reading_valid"
public_flat_rd -module "skd_pm" -var "m_reading_tag"
public_flat_rd -module "skd_pm" -var "m_reading_value"
public_flat_rd -module "skd_pm" -var "m_reading_generation"
public_flat_rd -module "skd_pm" -var "m_reading_usable"
