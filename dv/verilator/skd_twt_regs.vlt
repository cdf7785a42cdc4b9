`verilator_config

// PORTS
public_flat_rw -module "skd_twt_regs" -var "clk"
public_flat_rw -module "skd_twt_regs" -var "rst"
public_flat_rw -module "skd_twt_regs" -var "epoch_tick"
public_flat_rw -module "skd_twt_regs" -var "s_reg_req"
public_flat_rw -module "skd_twt_regs" -var "s_reg_write"
public_flat_rw -module "skd_twt_regs" -var "s_reg_addr"
public_flat_rw -module "skd_twt_regs" -var "s_reg_wdata"
public_flat_rd -module "skd_twt_regs" -var "s_reg_ack"
public_flat_rd -module "skd_twt_regs" -var "s_reg_rdata"
public_flat_rd -module "skd_twt_regs" -var "s_reg_err"
public_flat_rd -module "skd_twt_regs" -var "enable"
public_flat_rd -module "skd_twt_regs" -var "cal_enable"
public_flat_rd -module "skd_twt_regs" -var "k_setting"
public_flat_rd -module "skd_twt_regs" -var "phase_written"
public_flat_rd -module "skd_twt_regs" -var "tx_delay"
public_flat_rd -module "skd_twt_regs" -var "ratio"
public_flat_rd -module "skd_twt_regs" -var "gnss_bias"
public_flat_rd -module "skd_twt_regs" -var "a0_load"
public_flat_rd -module "skd_twt_regs" -var "a0_load_value"
public_flat_rd -module "skd_twt_regs" -var "win_before"
public_flat_rd -module "skd_twt_regs" -var "win_after"
public_flat_rd -module "skd_twt_regs" -var "rtt_gate"
public_flat_rd -module "skd_twt_regs" -var "cal_gate"
public_flat_rd -module "skd_twt_regs" -var "link_timeout"
public_flat_rw -module "skd_twt_regs" -var "link_up"
public_flat_rw -module "skd_twt_regs" -var "calibrated"
public_flat_rw -module "skd_twt_regs" -var "sum_phase"
public_flat_rw -module "skd_twt_regs" -var "sum_count"
public_flat_rw -module "skd_twt_regs" -var "last_mark_tag"
public_flat_rw -module "skd_twt_regs" -var "a0"
public_flat_rw -module "skd_twt_regs" -var "result_tag"
public_flat_rw -module "skd_twt_regs" -var "result_flags"
public_flat_rw -module "skd_twt_regs" -var "result_theta"
public_flat_rw -module "skd_twt_regs" -var "result_d_ms"
public_flat_rw -module "skd_twt_regs" -var "result_rtt"
public_flat_rw -module "skd_twt_regs" -var "result_asymmetry"
public_flat_rw -module "skd_twt_regs" -var "count_events"
public_flat_rw -module "skd_twt_regs" -var "mark_unpaired"
public_flat_rw -module "skd_twt_regs" -var "irq_events"
public_flat_rd -module "skd_twt_regs" -var "fiber_event"
