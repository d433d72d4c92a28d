+incdir+rtl/include
rtl/pkg/vn_eq_pkg.sv
rtl/carrier/vn_carrier_tab_pkg.sv
rtl/common/vn_fifo_flop.sv
rtl/common/vn_atan.sv
rtl/common/vn_csel_add.sv
rtl/carrier/vn_carrier_rot.sv
rtl/carrier/vn_foe_pkg.sv
rtl/carrier/vn_foe_vidx.sv
rtl/carrier/vn_foe_est.sv
rtl/carrier/vn_foe_track.sv
rtl/carrier/vn_foe.sv
dv/unit/foe/tb_foe.sv
