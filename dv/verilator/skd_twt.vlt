`verilator_config

// PORTS
public_flat_rw -module "skd_twt" -var "clk"
public_flat_rw -module "skd_twt" -var "rst"
public_flat_rw -module "skd_twt" -var "mark_valid"
public_flat_rw -module "skd_twt" -var "mark_tag"
public_flat_rw -module "skd_twt" -var "mark_generation"
public_flat_rw -module "skd_twt" -var "mark_slewing"
public_flat_rw -module "skd_twt" -var "mark_time"
public_flat_rd -module "skd_twt" -var "link_enable"
public_flat_rd -module "skd_twt" -var "link_phase"
public_flat_rw -module "skd_twt" -var "tod_time"
public_flat_rw -module "skd_twt" -var "tod_generation"
public_flat_rw -module "skd_twt" -var "tod_slewing"
public_flat_rw -module "skd_twt" -var "epoch_tick"
public_flat_rw -module "skd_twt" -var "s_fib_valid"
public_flat_rw -module "skd_twt" -var "s_fib_port"
public_flat_rw -module "skd_twt" -var "s_fib_time"
public_flat_rw -module "skd_twt" -var "s_fib_generation"
public_flat_rw -module "skd_twt" -var "delivery_bound"
public_flat_rw -module "skd_twt" -var "step_generation"
public_flat_rw -module "skd_twt" -var "s_reading_valid"
public_flat_rw -module "skd_twt" -var "s_reading_tag"
public_flat_rw -module "skd_twt" -var "s_reading_value"
public_flat_rw -module "skd_twt" -var "s_reading_generation"
public_flat_rw -module "skd_twt" -var "s_reading_usable"
public_flat_rw -module "skd_twt" -var "gnss_mode"
public_flat_rd -module "skd_twt" -var "m_fib_tx_valid"
public_flat_rw -module "skd_twt" -var "m_fib_tx_ready"
public_flat_rd -module "skd_twt" -var "m_fib_tx_data"
public_flat_rd -module "skd_twt" -var "m_fib_tx_last"
public_flat_rw -module "skd_twt" -var "s_fib_rx_valid"
public_flat_rw -module "skd_twt" -var "s_fib_rx_data"
public_flat_rw -module "skd_twt" -var "s_fib_rx_first"
public_flat_rw -module "skd_twt" -var "s_fib_rx_last"
public_flat_rw -module "skd_twt" -var "s_fib_rx_error"
public_flat_rd -module "skd_twt" -var "fiber_event"
public_flat_rw -module "skd_twt" -var "s_reg_req"
public_flat_rw -module "skd_twt" -var "s_reg_write"
public_flat_rw -module "skd_twt" -var "s_reg_addr"
public_flat_rw -module "skd_twt" -var "s_reg_wdata"
public_flat_rd -module "skd_twt" -var "s_reg_ack"
public_flat_rd -module "skd_twt" -var "s_reg_rdata"
public_flat_rd -module "skd_twt" -var "s_reg_err"
