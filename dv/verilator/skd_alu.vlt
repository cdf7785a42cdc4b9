`verilator_config

// PORTS
public_flat_rw -module "skd_alu" -var "clk"
public_flat_rw -module "skd_alu" -var "rst"
public_flat_rw -module "skd_alu" -var "program_start"
public_flat_rd -module "skd_alu" -var "m_ls_rd"
public_flat_rd -module "skd_alu" -var "m_ls_wr"
public_flat_rd -module "skd_alu" -var "m_ls_addr"
public_flat_rd -module "skd_alu" -var "m_ls_wdata"
public_flat_rw -module "skd_alu" -var "m_ls_rdata"
public_flat_rd -module "skd_alu" -var "saturation"
public_flat_rd -module "skd_alu" -var "overrun"
public_flat_rw -module "skd_alu" -var "s_reg_req"
public_flat_rw -module "skd_alu" -var "s_reg_write"
public_flat_rw -module "skd_alu" -var "s_reg_addr"
public_flat_rw -module "skd_alu" -var "s_reg_wdata"
public_flat_rd -module "skd_alu" -var "s_reg_ack"
public_flat_rd -module "skd_alu" -var "s_reg_rdata"
public_flat_rd -module "skd_alu" -var "s_reg_err"
