[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vn_eq_pkg.sv vn_eq_regs_pkg.sv vn_regs_fields_pkg.sv vn_desc_queue.sv vn_seq.sv vn_formal_start.sv vn_seq_formal.sv --top vn_seq_formal
prep -top vn_seq_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
rtl/pkg/vn_eq_regs_pkg.sv
rtl/ctrl/vn_regs_fields_pkg.sv
rtl/ctrl/vn_desc_queue.sv
rtl/ctrl/vn_seq.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_seq_formal.sv
