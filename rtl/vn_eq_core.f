+incdir+rtl/include
rtl/pkg/vn_eq_pkg.sv
rtl/ingest/vn_aaf_tab_pkg.sv
rtl/pkg/vn_eq_regs_pkg.sv
rtl/carrier/vn_carrier_tab_pkg.sv
rtl/common/vn_ram_pkg.sv
rtl/common/vn_rst_sync.sv
rtl/common/macros/vn_sram_model.sv
rtl/common/macros/vn_regfile_model.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/vn_ram_1rw.sv
rtl/common/vn_ram_1r1w.sv
rtl/common/vn_fifo_flop.sv
rtl/common/vn_fifo_sp.sv
rtl/common/vn_atan.sv
rtl/common/vn_carry_save.sv
rtl/common/vn_carry_save_chain.sv
rtl/common/vn_csel_add.sv
rtl/ctrl/vn_regs_fields_pkg.sv
rtl/ctrl/vn_axil_slave.sv
rtl/ctrl/vn_coef_shadow.sv
rtl/ctrl/vn_desc_queue.sv
rtl/ctrl/vn_win_port.sv
rtl/ctrl/vn_regs.sv
rtl/ctrl/vn_seq.sv
rtl/ctrl/vn_ctrl.sv
rtl/ingest/vn_deskew.sv
rtl/ingest/vn_dcgain.sv
rtl/ingest/vn_aaf.sv
rtl/ingest/vn_ingest.sv
rtl/resampler/vn_rs_pkg.sv
rtl/resampler/vn_rs_buffer.sv
rtl/resampler/vn_rs_nco.sv
rtl/resampler/vn_farrow.sv
rtl/resampler/vn_rs_sum.sv
rtl/resampler/vn_rs_mult.sv
rtl/resampler/vn_ted.sv
rtl/resampler/vn_ted_pass.sv
rtl/resampler/vn_ted_target.sv
rtl/resampler/vn_ted_pull.sv
rtl/resampler/vn_rs_loop.sv
rtl/resampler/vn_resampler.sv
rtl/eq/vn_add_tree.sv
rtl/eq/vn_side_delay.sv
rtl/eq/vn_mimo.sv
rtl/eq/vn_butterfly.sv
rtl/carrier/vn_carrier_rot.sv
rtl/carrier/vn_foe_pkg.sv
rtl/carrier/vn_foe_vidx.sv
rtl/carrier/vn_foe_est.sv
rtl/carrier/vn_foe_track.sv
rtl/carrier/vn_foe.sv
rtl/carrier/vn_bps_dist.sv
rtl/carrier/vn_bps_window.sv
rtl/carrier/vn_bps_argmin.sv
rtl/carrier/vn_bps_unwrap.sv
rtl/carrier/vn_bps.sv
rtl/decide/vn_prbs_check.sv
rtl/decide/vn_decide.sv
rtl/stats/vn_stats_sum.sv
rtl/stats/vn_stats_acc.sv
rtl/stats/vn_stats_hist.sv
rtl/stats/vn_stats.sv
rtl/bus/vn_outq.sv
rtl/adapt/vn_adapt_pkg.sv
rtl/adapt/vn_adapt_cal_tab_pkg.sv
rtl/adapt/vn_adapt_hist.sv
rtl/adapt/vn_adapt_grad_scale.sv
rtl/adapt/vn_adapt_grad_drain.sv
rtl/adapt/vn_adapt_grad_bfly.sv
rtl/adapt/vn_adapt_grad_mimo.sv
rtl/adapt/vn_adapt_grad.sv
rtl/adapt/vn_adapt_err.sv
rtl/adapt/vn_adapt_seq.sv
rtl/adapt/vn_adapt_ctl.sv
rtl/adapt/vn_adapt_ctap.sv
rtl/adapt/vn_adapt_mirror.sv
rtl/adapt/vn_adapt_sched.sv
rtl/adapt/vn_adapt_short_err.sv
rtl/adapt/vn_adapt_short.sv
rtl/adapt/vn_adapt_snap.sv
rtl/adapt/vn_adapt_cal_iq.sv
rtl/adapt/vn_adapt_cal_image.sv
rtl/adapt/vn_adapt_cal_tone.sv
rtl/adapt/vn_adapt_cal_skew.sv
rtl/adapt/vn_adapt_cal_sched.sv
rtl/adapt/vn_adapt_cal_store.sv
rtl/adapt/vn_adapt_cal_view.sv
rtl/adapt/vn_adapt_cal.sv
rtl/adapt/vn_adapt.sv
rtl/top/vn_eq_core.sv
