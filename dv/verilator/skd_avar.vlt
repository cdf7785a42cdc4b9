`verilator_config

// PORTS
public_flat_rw -module "skd_avar" -var "clk"
public_flat_rw -module "skd_avar" -var "rst"
public_flat_rw -module "skd_avar" -var "epoch_tick"
public_flat_rw -module "skd_avar" -var "interval_changed"
public_flat_rw -module "skd_avar" -var "interval_us"
public_flat_rw -module "skd_avar" -var "s_reg_req"
public_flat_rw -module "skd_avar" -var "s_reg_write"
public_flat_rw -module "skd_avar" -var "s_reg_addr"
public_flat_rw -module "skd_avar" -var "s_reg_wdata"
public_flat_rd -module "skd_avar" -var "s_reg_ack"
public_flat_rd -module "skd_avar" -var "s_reg_rdata"
public_flat_rd -module "skd_avar" -var "s_reg_err"
public_flat_rw -module "skd_avar" -var "s_ls_rd"
public_flat_rw -module "skd_avar" -var "s_ls_wr"
public_flat_rw -module "skd_avar" -var "s_ls_addr"
public_flat_rw -module "skd_avar" -var "s_ls_wdata"
public_flat_rd -module "skd_avar" -var "s_ls_rdata"
