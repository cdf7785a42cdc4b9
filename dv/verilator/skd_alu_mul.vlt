`verilator_config

// PORTS
public_flat_rw -module "skd_alu_mul" -var "clk"
public_flat_rw -module "skd_alu_mul" -var "rst"
public_flat_rw -module "skd_alu_mul" -var "issue"
public_flat_rw -module "skd_alu_mul" -var "saturate"
public_flat_rw -module "skd_alu_mul" -var "signed_a"
public_flat_rw -module "skd_alu_mul" -var "signed_b"
public_flat_rw -module "skd_alu_mul" -var "shift"
public_flat_rw -module "skd_alu_mul" -var "half_a"
public_flat_rw -module "skd_alu_mul" -var "half_b"
public_flat_rd -module "skd_alu_mul" -var "result_valid"
public_flat_rd -module "skd_alu_mul" -var "result"
public_flat_rd -module "skd_alu_mul" -var "clamped"
