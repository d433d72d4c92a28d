[tasks]
prove
cover
stop
ar_end

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
stop: mode bmc
stop: depth 8
ar_end: mode bmc
ar_end: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices
stop: smtbmc yices
ar_end: smtbmc yices

[script]
prove: read_slang -DFORMAL -I. vn_eq_pkg.sv vn_fifo_flop.sv vn_fifo_sp_stub.sv vn_rdma.sv vn_formal_start.sv vn_rdma_formal.sv --top vn_rdma_formal
cover: read_slang -DFORMAL -DRDMA_BURST_MODEL -I. vn_eq_pkg.sv vn_fifo_flop.sv vn_fifo_sp_stub.sv vn_rdma.sv vn_formal_start.sv vn_rdma_formal.sv --top vn_rdma_formal
stop: read_slang -DFORMAL -DRDMA_BURST_MODEL -DRDMA_STOP_ANY -I. vn_eq_pkg.sv vn_fifo_flop.sv vn_fifo_sp_stub.sv vn_rdma.sv vn_formal_start.sv vn_rdma_formal.sv --top vn_rdma_formal
ar_end: read_slang -DFORMAL -DRDMA_BURST_MODEL -DRDMA_AR_AFTER_END -I. vn_eq_pkg.sv vn_fifo_flop.sv vn_fifo_sp_stub.sv vn_rdma.sv vn_formal_start.sv vn_rdma_formal.sv --top vn_rdma_formal
prep -top vn_rdma_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
rtl/common/vn_fifo_flop.sv
dv/formal/vn_fifo_sp_stub.sv
rtl/bus/vn_rdma.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_rdma_formal.sv
