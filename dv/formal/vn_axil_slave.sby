[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. vn_eq_pkg.sv vn_axil_slave.sv vn_formal_start.sv vn_axil_slave_formal.sv --top vn_axil_slave_formal
prep -top vn_axil_slave_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
rtl/ctrl/vn_axil_slave.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_axil_slave_formal.sv
