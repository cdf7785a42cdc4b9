`verilator_config

// PORTS
public_flat_rw -module "skd_fifo" -var "clk"
public_flat_rw -module "skd_fifo" -var "rst"
public_flat_rw -module "skd_fifo" -var "s_valid"
public_flat_rd -module "skd_fifo" -var "s_ready"
public_flat_rw -module "skd_fifo" -var "s_data"
public_flat_rd -module "skd_fifo" -var "m_valid"
public_flat_rw -module "skd_fifo" -var "m_ready"
public_flat_rd -module "skd_fifo" -var "m_data"
public_flat_rd -module "skd_fifo" -var "level"
