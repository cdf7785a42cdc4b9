`verilator_config

// PORTS
public_flat_rw -module "skd_gref" -var "clk"
public_flat_rw -module "skd_gref" -var "rst"
public_flat_rw -module "skd_gref" -var "s_gnss_valid"
public_flat_rw -module "skd_gref" -var "s_gnss_coarse"
public_flat_rw -module "skd_gref" -var "s_gnss_fine"
public_flat_rw -module "skd_gref" -var "s_gnss_latency"
public_flat_rw -module "skd_gref" -var "s_gnss_time"
public_flat_rw -module "skd_gref" -var "coarse_count"
public_flat_rw -module "skd_gref" -var "tod_time"
public_flat_rw -module "skd_gref" -var "epoch_tick"
public_flat_rw -module "skd_gref" -var "grid_time"
public_flat_rw -module "skd_gref" -var "epoch_tag"
public_flat_rw -module "skd_gref" -var "interval_us"
public_flat_rd -module "skd_gref" -var "m_ref_valid"
public_flat_rd -module "skd_gref" -var "m_ref_coarse"
public_flat_rd -module "skd_gref" -var "m_ref_offset"
public_flat_rd -module "skd_gref" -var "m_ref_time"
public_flat_rd -module "skd_gref" -var "program_start"
public_flat_rd -module "skd_gref" -var "lock_event"
public_flat_rd -module "skd_gref" -var "holdover_event"
public_flat_rd -module "skd_gref" -var "gnss_mode"
public_flat_rw -module "skd_gref" -var "s_reg_req"
public_flat_rw -module "skd_gref" -var "s_reg_write"
public_flat_rw -module "skd_gref" -var "s_reg_addr"
public_flat_rw -module "skd_gref" -var "s_reg_wdata"
public_flat_rd -module "skd_gref" -var "s_reg_ack"
public_flat_rd -module "skd_gref" -var "s_reg_rdata"
public_flat_rd -module "skd_gref" -var "s_reg_err"
public_flat_rw -module "skd_gref" -var "s_ls_rd"
public_flat_rw -module "skd_gref" -var "s_ls_wr"
public_flat_rw -module "skd_gref" -var "s_ls_addr"
public_flat_rw -module "skd_gref" -var "s_ls_wdata"
public_flat_rd -module "skd_gref" -var "s_ls_rdata"

// HOLDOVER STATE
public_flat_rw -module "skd_gref_decide" -var "hold_extra_reg"
public_flat_rw -module "skd_gref_decide" -var "hold_epochs_reg"
