-f rtl/vn_eq_core.f
rtl/bus/vn_sin.sv
rtl/bus/vn_sout.sv
rtl/top/vn_eq_stream_top.sv
