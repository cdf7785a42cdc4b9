+incdir+rtl/include
+incdir+rtl/alu
-f rtl/common/skd_common.f
rtl/tod/skd_tod.v
rtl/tod/skd_tod_counter.v
rtl/tod/skd_tod_div12.v
rtl/tod/skd_tod_grid.v
rtl/tod/skd_tod_inc.v
rtl/tod/skd_tod_link.v
rtl/tod/skd_tod_offset.v
rtl/tod/skd_tod_pulse.v
rtl/tod/skd_tod_regs.v
rtl/tod/skd_tod_step.v
rtl/tsc/skd_tsc.v
rtl/tsc/skd_tsc_buffer.v
rtl/tsc/skd_tsc_capture.v
rtl/tsc/skd_tsc_generation.v
rtl/tsc/skd_tsc_key.v
rtl/tsc/skd_tsc_merge.v
rtl/tsc/skd_tsc_regs.v
rtl/tsc/skd_tsc_reorder.v
rtl/tsc/skd_tsc_route.v
rtl/tsc/skd_tsc_slots.v
rtl/tsc/skd_tsc_step.v
rtl/tsc/skd_tsc_watermark.v
rtl/dnl/skd_dnl.v
rtl/dnl/skd_dnl_build.v
rtl/dnl/skd_dnl_ctrl.v
rtl/dnl/skd_dnl_fine.v
rtl/dnl/skd_dnl_hist.v
rtl/dnl/skd_dnl_table.v
rtl/lbk/skd_lbk.v
rtl/lbk/skd_lbk_corr.v
rtl/lbk/skd_lbk_regs.v
rtl/lbk/skd_lbk_sched.v
rtl/lbk/skd_lbk_track.v
rtl/gref/skd_gref.v
rtl/gref/skd_gref_add.v
rtl/gref/skd_gref_corr.v
rtl/gref/skd_gref_decide.v
rtl/gref/skd_gref_grid.v
rtl/gref/skd_gref_regs.v
rtl/gref/skd_gref_time_diff.v
rtl/pm/skd_pm.v
rtl/pm/skd_pm_bedge.v
rtl/pm/skd_pm_div3.v
rtl/pm/skd_pm_ref.v
rtl/pm/skd_pm_regs.v
rtl/alu/skd_alu.v
rtl/alu/skd_alu_exec.v
rtl/alu/skd_alu_mul.v
rtl/alu/skd_alu_regfile.v
rtl/alu/skd_alu_rom.v
rtl/alu/skd_alu_seed.v
rtl/avar/skd_avar.v
rtl/avar/skd_avar_host.v
rtl/avar/skd_avar_sched.v
rtl/ens/skd_ens.v
rtl/ens/skd_ens_check.v
rtl/ens/skd_ens_host.v
rtl/srv/skd_srv.v
rtl/srv/skd_srv_spi.v
rtl/twt/skd_twt.v
rtl/twt/skd_twt_bound.v
rtl/twt/skd_twt_cal.v
rtl/twt/skd_twt_cal_parts.v
rtl/twt/skd_twt_compress.v
rtl/twt/skd_twt_crc.v
rtl/twt/skd_twt_engine.v
rtl/twt/skd_twt_engine_add.v
rtl/twt/skd_twt_engine_delay.v
rtl/twt/skd_twt_engine_diff.v
rtl/twt/skd_twt_engine_mul.v
rtl/twt/skd_twt_engine_sample.v
rtl/twt/skd_twt_link.v
rtl/twt/skd_twt_mark_queue.v
rtl/twt/skd_twt_pair.v
rtl/twt/skd_twt_part_add.v
rtl/twt/skd_twt_port.v
rtl/twt/skd_twt_regs.v
rtl/twt/skd_twt_rx.v
rtl/twt/skd_twt_time_add.v
rtl/twt/skd_twt_time_compare.v
rtl/twt/skd_twt_tx.v
rtl/twt/skd_twt_unpaired_counter.v
rtl/csr/skd_csr.v
rtl/csr/skd_csr_axil.v
rtl/csr/skd_csr_stream.v
rtl/top/skd_gnssdo.v
