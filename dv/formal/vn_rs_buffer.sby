[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -I. vn_eq_pkg.sv vn_rs_buffer.sv vn_formal_start.sv vn_rs_buffer_formal.sv --top vn_rs_buffer_formal
prep -top vn_rs_buffer_formal

[files]
rtl/include/vn_assert.svh
rtl/pkg/vn_eq_pkg.sv
rtl/resampler/vn_rs_buffer.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_rs_buffer_formal.sv
