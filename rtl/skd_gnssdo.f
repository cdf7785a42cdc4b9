+incdir+rtl/include
+incdir+rtl/alu
-f rtl/common/skd_common.f
rtl/tsc/skd_tsc.v
rtl/tsc/skd_tsc_capture.v
rtl/tsc/skd_tsc_key.v
rtl/tsc/skd_tsc_merge.v
rtl/tsc/skd_tsc_regs.v
rtl/tsc/skd_tsc_reorder.v
rtl/tsc/skd_tsc_route.v
rtl/tsc/skd_tsc_watermark.v
rtl/dnl/skd_dnl.v
rtl/dnl/skd_dnl_build.v
rtl/dnl/skd_dnl_ctrl.v
rtl/dnl/skd_dnl_fine.v
rtl/dnl/skd_dnl_hist.v
rtl/dnl/skd_dnl_table.v
rtl/alu/skd_alu.v
rtl/alu/skd_alu_exec.v
rtl/alu/skd_alu_mul.v
rtl/alu/skd_alu_regfile.v
rtl/alu/skd_alu_seed.v
rtl/avar/skd_avar.v
rtl/avar/skd_avar_host.v
rtl/avar/skd_avar_sched.v
rtl/ens/skd_ens.v
rtl/ens/skd_ens_check.v
rtl/ens/skd_ens_host.v
rtl/csr/skd_csr.v
rtl/csr/skd_csr_axil.v
rtl/csr/skd_csr_stream.v
rtl/top/skd_gnssdo.v
