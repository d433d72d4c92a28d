[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. vn_eq_pkg.sv vn_fifo_flop.sv vn_fifo_sp_stub.sv vn_wdma.sv vn_formal_start.sv vn_wdma_formal.sv --top vn_wdma_formal
prep -top vn_wdma_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
rtl/common/vn_fifo_flop.sv
dv/formal/vn_fifo_sp_stub.sv
rtl/bus/vn_wdma.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_wdma_formal.sv
