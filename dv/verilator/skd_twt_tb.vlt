`verilator_config

// PORTS
public_flat_rw -module "skd_twt_tb" -var "clk"
public_flat_rw -module "skd_twt_tb" -var "rst"
public_flat_rw -module "skd_twt_tb" -var "mark_valid"
public_flat_rw -module "skd_twt_tb" -var "mark_tag"
public_flat_rw -module "skd_twt_tb" -var "mark_generation"
public_flat_rw -module "skd_twt_tb" -var "mark_slewing"
public_flat_rw -module "skd_twt_tb" -var "mark_time"
public_flat_rd -module "skd_twt_tb" -var "link_enable"
public_flat_rd -module "skd_twt_tb" -var "link_phase"
public_flat_rw -module "skd_twt_tb" -var "tod_generation"
public_flat_rw -module "skd_twt_tb" -var "tod_slewing"
public_flat_rd -module "skd_twt_tb" -var "tod_time"
public_flat_rd -module "skd_twt_tb" -var "epoch_tick"
public_flat_rw -module "skd_twt_tb" -var "s_fib_valid"
public_flat_rw -module "skd_twt_tb" -var "s_fib_port"
public_flat_rw -module "skd_twt_tb" -var "s_fib_time"
public_flat_rw -module "skd_twt_tb" -var "s_fib_generation"
public_flat_rw -module "skd_twt_tb" -var "s_reading_valid"
public_flat_rw -module "skd_twt_tb" -var "s_reading_tag"
public_flat_rw -module "skd_twt_tb" -var "s_reading_value"
public_flat_rw -module "skd_twt_tb" -var "s_reading_generation"
public_flat_rw -module "skd_twt_tb" -var "s_reading_usable"
public_flat_rw -module "skd_twt_tb" -var "gnss_mode"
public_flat_rd -module "skd_twt_tb" -var "fiber_event"
public_flat_rd -module "skd_twt_tb" -var "m_fib_tx_valid"
public_flat_rw -module "skd_twt_tb" -var "m_fib_tx_ready"
public_flat_rd -module "skd_twt_tb" -var "m_fib_tx_data"
public_flat_rd -module "skd_twt_tb" -var "m_fib_tx_last"
public_flat_rw -module "skd_twt_tb" -var "s_fib_rx_valid"
public_flat_rw -module "skd_twt_tb" -var "s_fib_rx_data"
public_flat_rw -module "skd_twt_tb" -var "s_fib_rx_first"
public_flat_rw -module "skd_twt_tb" -var "s_fib_rx_last"
public_flat_rw -module "skd_twt_tb" -var "s_fib_rx_error"
public_flat_rw -module "skd_twt_tb" -var "s_reg_req"
public_flat_rw -module "skd_twt_tb" -var "s_reg_write"
public_flat_rw -module "skd_twt_tb" -var "s_reg_addr"
public_flat_rw -module "skd_twt_tb" -var "s_reg_wdata"
public_flat_rd -module "skd_twt_tb" -var "s_reg_ack"
public_flat_rd -module "skd_twt_tb" -var "s_reg_rdata"
public_flat_rd -module "skd_twt_tb" -var "s_reg_err"
public_flat_rw -module "skd_twt_tb" -var "tb_fast"
public_flat_rw -module "skd_twt_tb" -var "tb_rx_load"
public_flat_rw -module "skd_twt_tb" -var "tb_rx_frame"
public_flat_rd -module "skd_twt_tb" -var "tb_tx_done"
public_flat_rd -module "skd_twt_tb" -var "tb_tx_frame"
public_flat_rd -module "skd_twt_tb" -var "tb_tx_length"
public_flat_rw -module "skd_twt_tb" -var "tb_read_start"
public_flat_rw -module "skd_twt_tb" -var "tb_read_addr"
public_flat_rw -module "skd_twt_tb" -var "tb_read_count"
public_flat_rd -module "skd_twt_tb" -var "tb_read_done"
public_flat_rd -module "skd_twt_tb" -var "tb_read_data"
public_flat_rd -module "skd_twt_tb" -var "tb_read_err"
