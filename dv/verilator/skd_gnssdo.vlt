`verilator_config

// PORTS
public_flat_rw -module "skd_gnssdo" -var "clk"
public_flat_rw -module "skd_gnssdo" -var "rst"
public_flat_rw -module "skd_gnssdo" -var "tdc_valid"
public_flat_rw -module "skd_gnssdo" -var "tdc_code"
public_flat_rd -module "skd_gnssdo" -var "fe_cal_sel"
public_flat_rd -module "skd_gnssdo" -var "lbk_pulse"
public_flat_rd -module "skd_gnssdo" -var "lbk_fine"
public_flat_rd -module "skd_gnssdo" -var "lbk_sel"
public_flat_rd -module "skd_gnssdo" -var "pps_pulse"
public_flat_rd -module "skd_gnssdo" -var "pps_fine"
public_flat_rd -module "skd_gnssdo" -var "fib_mark_pulse"
public_flat_rd -module "skd_gnssdo" -var "fib_mark_fine"
public_flat_rd -module "skd_gnssdo" -var "m_fib_tx_valid"
public_flat_rw -module "skd_gnssdo" -var "m_fib_tx_ready"
public_flat_rd -module "skd_gnssdo" -var "m_fib_tx_data"
public_flat_rd -module "skd_gnssdo" -var "m_fib_tx_last"
public_flat_rw -module "skd_gnssdo" -var "s_fib_rx_valid"
public_flat_rw -module "skd_gnssdo" -var "s_fib_rx_data"
public_flat_rw -module "skd_gnssdo" -var "s_fib_rx_first"
public_flat_rw -module "skd_gnssdo" -var "s_fib_rx_last"
public_flat_rw -module "skd_gnssdo" -var "s_fib_rx_error"
public_flat_rd -module "skd_gnssdo" -var "dac_sclk"
public_flat_rd -module "skd_gnssdo" -var "dac_mosi"
public_flat_rd -module "skd_gnssdo" -var "dac_cs_n"
public_flat_rw -module "skd_gnssdo" -var "s_axil_awaddr"
public_flat_rw -module "skd_gnssdo" -var "s_axil_awprot"
public_flat_rw -module "skd_gnssdo" -var "s_axil_awvalid"
public_flat_rd -module "skd_gnssdo" -var "s_axil_awready"
public_flat_rw -module "skd_gnssdo" -var "s_axil_wdata"
public_flat_rw -module "skd_gnssdo" -var "s_axil_wstrb"
public_flat_rw -module "skd_gnssdo" -var "s_axil_wvalid"
public_flat_rd -module "skd_gnssdo" -var "s_axil_wready"
public_flat_rd -module "skd_gnssdo" -var "s_axil_bresp"
public_flat_rd -module "skd_gnssdo" -var "s_axil_bvalid"
public_flat_rw -module "skd_gnssdo" -var "s_axil_bready"
public_flat_rw -module "skd_gnssdo" -var "s_axil_araddr"
public_flat_rw -module "skd_gnssdo" -var "s_axil_arprot"
public_flat_rw -module "skd_gnssdo" -var "s_axil_arvalid"
public_flat_rd -module "skd_gnssdo" -var "s_axil_arready"
public_flat_rd -module "skd_gnssdo" -var "s_axil_rdata"
public_flat_rd -module "skd_gnssdo" -var "s_axil_rresp"
public_flat_rd -module "skd_gnssdo" -var "s_axil_rvalid"
public_flat_rw -module "skd_gnssdo" -var "s_axil_rready"
public_flat_rd -module "skd_gnssdo" -var "m_axis_tdata"
public_flat_rd -module "skd_gnssdo" -var "m_axis_tvalid"
public_flat_rw -module "skd_gnssdo" -var "m_axis_tready"
public_flat_rd -module "skd_gnssdo" -var "m_axis_tlast"
public_flat_rd -module "skd_gnssdo" -var "irq"

// TIME-OF-DAY START STATE
public_flat_rw -module "skd_tod" -var "coarse_reg"
public_flat_rw -module "skd_pm_bedge" -var "residue_reg"
public_flat_rw -module "skd_tod_checker" -var "after_reset"
