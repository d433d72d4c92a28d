-f rtl/vn_eq_core.f
rtl/bus/vn_rdma.sv
rtl/bus/vn_wdma.sv
rtl/top/vn_eq_mem_top.sv
