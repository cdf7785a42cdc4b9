`verilator_config

// PORTS
public_flat_rw -module "tb_avar_stat" -var "clk"
public_flat_rw -module "tb_avar_stat" -var "rst"
public_flat_rw -module "tb_avar_stat" -var "epoch_tick"
public_flat_rw -module "tb_avar_stat" -var "interval_changed"
public_flat_rw -module "tb_avar_stat" -var "interval_us"
public_flat_rw -module "tb_avar_stat" -var "program_start"
public_flat_rw -module "tb_avar_stat" -var "pm_valid"
public_flat_rw -module "tb_avar_stat" -var "pm_x_ag"
public_flat_rw -module "tb_avar_stat" -var "pm_x_bg"
public_flat_rw -module "tb_avar_stat" -var "pm_x_ab"
public_flat_rw -module "tb_avar_stat" -var "srv_gain"
public_flat_rw -module "tb_avar_stat" -var "srv_dac_base"
public_flat_rw -module "tb_avar_stat" -var "srv_dac_prev"
public_flat_rw -module "tb_avar_stat" -var "s_reg_req"
public_flat_rw -module "tb_avar_stat" -var "s_reg_write"
public_flat_rw -module "tb_avar_stat" -var "s_reg_addr"
public_flat_rw -module "tb_avar_stat" -var "s_reg_wdata"
public_flat_rd -module "tb_avar_stat" -var "s_reg_ack"
public_flat_rd -module "tb_avar_stat" -var "s_reg_rdata"
public_flat_rd -module "tb_avar_stat" -var "s_reg_err"
public_flat_rd -module "tb_avar_stat" -var "member_drop"
public_flat_rd -module "tb_avar_stat" -var "saturation"
public_flat_rd -module "tb_avar_stat" -var "overrun"

// PROGRAM RUNS
public_flat_rd -module "skd_alu" -var "run_reg"
