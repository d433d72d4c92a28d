[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. vn_eq_pkg.sv vn_desc_queue.sv vn_formal_start.sv vn_desc_queue_formal.sv --top vn_desc_queue_formal
prep -top vn_desc_queue_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
rtl/ctrl/vn_desc_queue.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_desc_queue_formal.sv
