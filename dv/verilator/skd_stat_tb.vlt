`verilator_config

// PORTS
public_flat_rw -module "skd_stat_tb" -var "clk"
public_flat_rw -module "skd_stat_tb" -var "rst"
public_flat_rw -module "skd_stat_tb" -var "program_start"
public_flat_rw -module "skd_stat_tb" -var "epoch_tick"
public_flat_rw -module "skd_stat_tb" -var "interval_changed"
public_flat_rw -module "skd_stat_tb" -var "interval_us"
public_flat_rw -module "skd_stat_tb" -var "tod_slewing"
public_flat_rw -module "skd_stat_tb" -var "tb_write"
public_flat_rw -module "skd_stat_tb" -var "tb_addr"
public_flat_rw -module "skd_stat_tb" -var "tb_data"
public_flat_rw -module "skd_stat_tb" -var "reg_req"
public_flat_rw -module "skd_stat_tb" -var "reg_write"
public_flat_rw -module "skd_stat_tb" -var "reg_addr"
public_flat_rw -module "skd_stat_tb" -var "reg_wdata"
public_flat_rd -module "skd_stat_tb" -var "reg_ack"
public_flat_rd -module "skd_stat_tb" -var "reg_rdata"
public_flat_rd -module "skd_stat_tb" -var "reg_err"
public_flat_rd -module "skd_stat_tb" -var "loop_rate"
public_flat_rd -module "skd_stat_tb" -var "loop_rate_enable"
public_flat_rd -module "skd_stat_tb" -var "loop_step_valid"
public_flat_rd -module "skd_stat_tb" -var "loop_step_amount"
public_flat_rd -module "skd_stat_tb" -var "loop_slew_valid"
public_flat_rd -module "skd_stat_tb" -var "loop_slew_negative"
public_flat_rd -module "skd_stat_tb" -var "loop_slew_count"
public_flat_rd -module "skd_stat_tb" -var "loop_slew_rem"
public_flat_rd -module "skd_stat_tb" -var "dac_sclk"
public_flat_rd -module "skd_stat_tb" -var "dac_mosi"
public_flat_rd -module "skd_stat_tb" -var "dac_cs_n"
public_flat_rd -module "skd_stat_tb" -var "dac_limit"
public_flat_rd -module "skd_stat_tb" -var "saturation"
public_flat_rd -module "skd_stat_tb" -var "overrun"
public_flat_rd -module "skd_stat_tb" -var "member_drop"
public_flat_rd -module "skd_stat_tb" -var "ls_rd"
public_flat_rd -module "skd_stat_tb" -var "ls_wr"
public_flat_rd -module "skd_stat_tb" -var "ls_addr"

// PROGRAM RUNS
public_flat_rd -module "skd_alu" -var "run_reg"
public_flat_rd -module "skd_alu" -var "last_cycles_reg"

// SERVO AND REGISTER FILE
public_flat_rd -module "skd_srv" -var "request_reg"
public_flat_rd -module "skd_alu_regfile" -var "regs_reg"
public_flat_rd -module "skd_ram_1rw" -var "storage"

// STATISTICS BUDGET
public_flat_rd -module "skd_avar" -var "due"
public_flat_rd -module "skd_ens" -var "flags_reg"
