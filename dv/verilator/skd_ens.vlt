`verilator_config

// PORTS
public_flat_rw -module "skd_ens" -var "clk"
public_flat_rw -module "skd_ens" -var "rst"
public_flat_rw -module "skd_ens" -var "epoch_tick"
public_flat_rd -module "skd_ens" -var "member_drop"
public_flat_rw -module "skd_ens" -var "s_reg_req"
public_flat_rw -module "skd_ens" -var "s_reg_write"
public_flat_rw -module "skd_ens" -var "s_reg_addr"
public_flat_rw -module "skd_ens" -var "s_reg_wdata"
public_flat_rd -module "skd_ens" -var "s_reg_ack"
public_flat_rd -module "skd_ens" -var "s_reg_rdata"
public_flat_rd -module "skd_ens" -var "s_reg_err"
public_flat_rw -module "skd_ens" -var "s_ls_rd"
public_flat_rw -module "skd_ens" -var "s_ls_wr"
public_flat_rw -module "skd_ens" -var "s_ls_addr"
public_flat_rw -module "skd_ens" -var "s_ls_wdata"
public_flat_rd -module "skd_ens" -var "s_ls_rdata"
