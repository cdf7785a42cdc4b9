`verilator_config

// PORTS
public_flat_rw -module "skd_event_counter" -var "clk"
public_flat_rw -module "skd_event_counter" -var "rst"
public_flat_rw -module "skd_event_counter" -var "clear"
public_flat_rw -module "skd_event_counter" -var "step"
public_flat_rd -module "skd_event_counter" -var "count"
