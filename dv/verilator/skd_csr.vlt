`verilator_config

// PORTS
public_flat_rw -module "skd_csr" -var "clk"
public_flat_rw -module "skd_csr" -var "rst"
public_flat_rw -module "skd_csr" -var "s_axil_awaddr"
public_flat_rw -module "skd_csr" -var "s_axil_awprot"
public_flat_rw -module "skd_csr" -var "s_axil_awvalid"
public_flat_rd -module "skd_csr" -var "s_axil_awready"
public_flat_rw -module "skd_csr" -var "s_axil_wdata"
public_flat_rw -module "skd_csr" -var "s_axil_wstrb"
public_flat_rw -module "skd_csr" -var "s_axil_wvalid"
public_flat_rd -module "skd_csr" -var "s_axil_wready"
public_flat_rd -module "skd_csr" -var "s_axil_bresp"
public_flat_rd -module "skd_csr" -var "s_axil_bvalid"
public_flat_rw -module "skd_csr" -var "s_axil_bready"
public_flat_rw -module "skd_csr" -var "s_axil_araddr"
public_flat_rw -module "skd_csr" -var "s_axil_arprot"
public_flat_rw -module "skd_csr" -var "s_axil_arvalid"
public_flat_rd -module "skd_csr" -var "s_axil_arready"
public_flat_rd -module "skd_csr" -var "s_axil_rdata"
public_flat_rd -module "skd_csr" -var "s_axil_rresp"
public_flat_rd -module "skd_csr" -var "s_axil_rvalid"
public_flat_rw -module "skd_csr" -var "s_axil_rready"
public_flat_rd -module "skd_csr" -var "m_axis_tdata"
public_flat_rd -module "skd_csr" -var "m_axis_tvalid"
public_flat_rw -module "skd_csr" -var "m_axis_tready"
public_flat_rd -module "skd_csr" -var "m_axis_tlast"
public_flat_rw -module "skd_csr" -var "s_rec_valid"
public_flat_rw -module "skd_csr" -var "s_rec_time"
public_flat_rw -module "skd_csr" -var "s_rec_channel"
public_flat_rw -module "skd_csr" -var "s_rec_flags"
public_flat_rd -module "skd_csr" -var "stream_loss"
public_flat_rw -module "skd_csr" -var "irq_events"
public_flat_rd -module "skd_csr" -var "irq"
public_flat_rd -module "skd_csr" -var "m_reg_req"
public_flat_rd -module "skd_csr" -var "m_reg_write"
public_flat_rd -module "skd_csr" -var "m_reg_addr"
public_flat_rd -module "skd_csr" -var "m_reg_wdata"
public_flat_rw -module "skd_csr" -var "m_reg_ack"
public_flat_rw -module "skd_csr" -var "m_reg_rdata"
public_flat_rw -module "skd_csr" -var "m_reg_err"

// STREAM LEVEL
public_flat_rd -module "skd_csr" -var "stream_level"
