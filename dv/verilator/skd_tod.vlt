`verilator_config

// PORTS
public_flat_rw -module "skd_tod" -var "clk"
public_flat_rw -module "skd_tod" -var "rst"
public_flat_rd -module "skd_tod" -var "coarse_count"
public_flat_rd -module "skd_tod" -var "tod_time"
public_flat_rd -module "skd_tod" -var "epoch_tick"
public_flat_rd -module "skd_tod" -var "grid_time"
public_flat_rd -module "skd_tod" -var "epoch_tag"
public_flat_rd -module "skd_tod" -var "interval_us"
public_flat_rd -module "skd_tod" -var "interval_next_us"
public_flat_rd -module "skd_tod" -var "interval_changed"
public_flat_rd -module "skd_tod" -var "tod_slewing"
public_flat_rd -module "skd_tod" -var "tod_generation"
public_flat_rd -module "skd_tod" -var "tick_tag"
public_flat_rw -module "skd_tod" -var "link_enable"
public_flat_rw -module "skd_tod" -var "link_phase"
public_flat_rd -module "skd_tod" -var "fib_mark_pulse"
public_flat_rd -module "skd_tod" -var "fib_mark_fine"
public_flat_rd -module "skd_tod" -var "mark_valid"
public_flat_rd -module "skd_tod" -var "mark_tag"
public_flat_rd -module "skd_tod" -var "mark_generation"
public_flat_rd -module "skd_tod" -var "mark_slewing"
public_flat_rd -module "skd_tod" -var "mark_time"
public_flat_rw -module "skd_tod" -var "hist_rd_en"
public_flat_rw -module "skd_tod" -var "hist_rd_addr"
public_flat_rd -module "skd_tod" -var "hist_rd_data"
public_flat_rw -module "skd_tod" -var "loop_rate"
public_flat_rw -module "skd_tod" -var "loop_rate_enable"
public_flat_rw -module "skd_tod" -var "loop_step_valid"
public_flat_rw -module "skd_tod" -var "loop_step_amount"
public_flat_rw -module "skd_tod" -var "loop_slew_valid"
public_flat_rw -module "skd_tod" -var "loop_slew_negative"
public_flat_rw -module "skd_tod" -var "loop_slew_count"
public_flat_rw -module "skd_tod" -var "loop_slew_rem"
public_flat_rd -module "skd_tod" -var "pps_pulse"
public_flat_rd -module "skd_tod" -var "pps_fine"
public_flat_rd -module "skd_tod" -var "step_done"
public_flat_rd -module "skd_tod" -var "step_refused"
public_flat_rd -module "skd_tod" -var "pulse_skipped"
public_flat_rd -module "skd_tod" -var "config_error"
public_flat_rw -module "skd_tod" -var "s_reg_req"
public_flat_rw -module "skd_tod" -var "s_reg_write"
public_flat_rw -module "skd_tod" -var "s_reg_addr"
public_flat_rw -module "skd_tod" -var "s_reg_wdata"
public_flat_rd -module "skd_tod" -var "s_reg_ack"
public_flat_rd -module "skd_tod" -var "s_reg_rdata"
public_flat_rd -module "skd_tod" -var "s_reg_err"
public_flat_rw -module "skd_tod" -var "s_ls_rd"
public_flat_rw -module "skd_tod" -var "s_ls_wr"
public_flat_rw -module "skd_tod" -var "s_ls_addr"
public_flat_rw -module "skd_tod" -var "s_ls_wdata"
public_flat_rd -module "skd_tod" -var "s_ls_rdata"
