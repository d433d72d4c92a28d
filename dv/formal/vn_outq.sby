[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. vn_eq_pkg.sv vn_fifo_sp_stub.sv vn_outq.sv vn_formal_start.sv vn_outq_formal.sv --top vn_outq_formal
prep -top vn_outq_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
dv/formal/vn_fifo_sp_stub.sv
rtl/bus/vn_outq.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_outq_formal.sv
