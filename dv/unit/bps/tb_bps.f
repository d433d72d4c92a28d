+incdir+rtl/include
rtl/pkg/vn_eq_pkg.sv
rtl/carrier/vn_carrier_tab_pkg.sv
rtl/common/vn_ram_pkg.sv
rtl/common/macros/vn_regfile_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/vn_ram_1r1w.sv
rtl/carrier/vn_carrier_rot.sv
rtl/carrier/vn_bps_argmin.sv
rtl/carrier/vn_bps_dist.sv
rtl/carrier/vn_bps_window.sv
rtl/carrier/vn_bps_unwrap.sv
rtl/carrier/vn_bps.sv
dv/unit/bps/tb_bps.sv
