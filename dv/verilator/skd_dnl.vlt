`verilator_config

// PORTS
public_flat_rw -module "skd_dnl" -var "clk"
public_flat_rw -module "skd_dnl" -var "rst"
public_flat_rw -module "skd_dnl" -var "s_stamp_valid"
public_flat_rw -module "skd_dnl" -var "s_stamp_channel"
public_flat_rw -module "skd_dnl" -var "s_stamp_code"
public_flat_rw -module "skd_dnl" -var "s_stamp_cal"
public_flat_rw -module "skd_dnl" -var "s_stamp_coarse"
public_flat_rw -module "skd_dnl" -var "s_stamp_time"
public_flat_rd -module "skd_dnl" -var "m_fine_valid"
public_flat_rd -module "skd_dnl" -var "m_fine_channel"
public_flat_rd -module "skd_dnl" -var "m_fine_code"
public_flat_rd -module "skd_dnl" -var "m_fine_cal"
public_flat_rd -module "skd_dnl" -var "m_fine_coarse"
public_flat_rd -module "skd_dnl" -var "m_fine_time"
public_flat_rd -module "skd_dnl" -var "m_fine_fine"
public_flat_rd -module "skd_dnl" -var "m_fine_uncal"
public_flat_rw -module "skd_dnl" -var "s_hit_valid"
public_flat_rw -module "skd_dnl" -var "s_hit_channel"
public_flat_rw -module "skd_dnl" -var "s_hit_code"
public_flat_rd -module "skd_dnl" -var "fe_cal_sel"
public_flat_rd -module "skd_dnl" -var "cal_active"
public_flat_rd -module "skd_dnl" -var "cal_done"
public_flat_rd -module "skd_dnl" -var "cal_error"
public_flat_rw -module "skd_dnl" -var "s_reg_req"
public_flat_rw -module "skd_dnl" -var "s_reg_write"
public_flat_rw -module "skd_dnl" -var "s_reg_addr"
public_flat_rw -module "skd_dnl" -var "s_reg_wdata"
public_flat_rd -module "skd_dnl" -var "s_reg_ack"
public_flat_rd -module "skd_dnl" -var "s_reg_rdata"
public_flat_rd -module "skd_dnl" -var "s_reg_err"

// CHANNEL CONTROL
public_flat_rw -module "skd_dnl_ctrl" -var "count_reg"
public_flat_rd -module "skd_dnl_ctrl" -var "building"
