+incdir+rtl/include
rtl/pkg/vn_eq_pkg.sv
rtl/ingest/vn_aaf_tab_pkg.sv
rtl/pkg/vn_eq_regs_pkg.sv
rtl/carrier/vn_carrier_tab_pkg.sv
rtl/common/vn_rst_sync.sv
rtl/common/vn_ram_1rw.sv
rtl/common/vn_ram_1r1w.sv
rtl/common/vn_fifo_flop.sv
rtl/common/vn_fifo_sp.sv
rtl/ctrl/vn_axil_slave.sv
rtl/ctrl/vn_coef_shadow.sv
rtl/ctrl/vn_desc_queue.sv
rtl/ctrl/vn_regs.sv
rtl/ctrl/vn_seq.sv
rtl/ctrl/vn_ctrl.sv
rtl/ingest/vn_deskew.sv
rtl/ingest/vn_dcgain.sv
rtl/ingest/vn_aaf.sv
rtl/ingest/vn_ingest.sv
rtl/resampler/vn_rs_buffer.sv
rtl/resampler/vn_rs_nco.sv
rtl/resampler/vn_farrow.sv
rtl/resampler/vn_resampler.sv
rtl/eq/vn_add_tree.sv
rtl/eq/vn_side_delay.sv
rtl/eq/vn_mimo.sv
rtl/eq/vn_butterfly.sv
rtl/carrier/vn_carrier_rot.sv
rtl/carrier/vn_foe.sv
rtl/carrier/vn_bps_dist.sv
rtl/carrier/vn_bps_window.sv
rtl/carrier/vn_bps_argmin.sv
rtl/carrier/vn_bps_unwrap.sv
rtl/carrier/vn_bps.sv
rtl/decide/vn_prbs_check.sv
rtl/decide/vn_decide.sv
rtl/bus/vn_outq.sv
rtl/top/vn_eq_core.sv
